// =============================================================================
// cm_fuse_mac_bind.sv : attaches the pulse checker to every macro sequencer
// =============================================================================

bind cm_fuse_mac cm_fuse_mac_props #(
    .ARRAY_BITS(ARRAY_BITS)
) u_mac_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rst_pin_ni   (rst_pin_ni),
    .timing_i     (timing_i),
    .supply_ok_i  (supply_ok_i),
    .req_valid_i  (req_valid_i),
    .req_ready_i  (req_ready_o),
    .req_op_i     (req_op_i),
    .req_word_i   (req_word_i),
    .req_mask_i   (req_mask_i),
    .done_i       (done_o),
    .window_lo_i  (window_lo_i),
    .window_hi_i  (window_hi_i),
    .fuse_addr_i  (fuse_addr_o),
    .fuse_read_i  (fuse_read_o),
    .fuse_pgm_en_i(fuse_pgm_en_o),
    .fuse_pulse_i (fuse_pulse_o)
);
