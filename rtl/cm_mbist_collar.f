+incdir+.
cm_repair_pkg.sv
cm_mbist_pkg.sv
cm_rst_sync.sv
cm_mbist_collar.sv
