+incdir+.
cm_repair_pkg.sv
cm_fuse_pkg.sv
cm_fuse_chip_pkg.sv
cm_rst_sync.sv
cm_sync.sv
cm_clk_gate.sv
cm_gated_reg.sv
cm_rf_1r1w.sv
cm_fuse_regs.sv
cm_fuse_mac.sv
cm_fuse_enc.sv
cm_fuse_dec.sv
cm_fuse_image.sv
cm_fuse_dist.sv
cm_fuse_ctrl_word.sv
cm_fuse_ctrl_seq.sv
cm_fuse_ctrl.sv
cm_fuse_top.sv
