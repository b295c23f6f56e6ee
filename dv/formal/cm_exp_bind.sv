// =============================================================================
// cm_exp_bind.sv : attaches the exporter checker to every exporter
// =============================================================================

bind cm_mbist_exp cm_exp_props u_exp_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mem_id_i   (mem_id_i),
    .mem_cfg_i  (mem_cfg_i),
    .rec_valid_i(rec_valid_i),
    .rec_ready_i(rec_ready_o),
    .rec_i      (rec_i),
    .abort_i    (abort_i),
    .exp_valid_i(exp_valid_o),
    .exp_ready_i(exp_ready_i),
    .exp_data_i (exp_data_o),
    .exp_first_i(exp_first_o),
    .exp_last_i (exp_last_o),
    .busy_i     (busy_o)
);
