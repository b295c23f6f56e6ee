+incdir+.
cm_repair_pkg.sv
cm_mbist_pkg.sv
cm_mbist_chip_pkg.sv
cm_rst_sync.sv
cm_sync.sv
cm_clk_gate.sv
cm_gated_reg.sv
cm_rf_1r1w.sv
cm_mbist_regs.sv
cm_mbist_seq_prog.sv
cm_mbist_seq.sv
cm_mbist_addr.sv
cm_mbist_bkg.sv
cm_mbist_tbus.sv
cm_mbist_cmp.sv
cm_mbist_bira_mr.sv
cm_mbist_bira_alloc.sv
cm_mbist_bira.sv
cm_mbist_rep.sv
cm_mbist_cam.sv
cm_mbist_hsc.sv
cm_mbist_exp.sv
cm_mbist_top.sv
