// =============================================================================
// cm_fuse_top_bind.sv : attaches the range and load checker to the top
// =============================================================================

// The proofs define the load bound of their array and read strobe, derived
// in the description of cm_fuse_top.sby
bind cm_fuse_top cm_fuse_top_props #(
`ifdef CM_FUSE_LOAD_BOUND
    .LOAD_BOUND   (`CM_FUSE_LOAD_BOUND),
    .LOAD_READ_MAX(T_READ_RESET),
`endif
    .ARRAY_BITS   (ARRAY_BITS)
) u_top_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rst_int_ni   (u_mac.rst_ni),
    .psel_i       (psel_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .sig_valid_i  (sig_valid_i),
    .rep_ready_i  (rep_ready_i),
    .dist_req_i   (dist_req_i),
    .load_done_i  (load_done_o),
    .fuse_addr_i  (fuse_addr_o),
    .fuse_read_i  (fuse_read_o),
    .fuse_pgm_en_i(fuse_pgm_en_o),
    .fuse_pulse_i (fuse_pulse_o),
    .window_lo_i  (u_mac.window_lo_i),
    .window_hi_i  (u_mac.window_hi_i),
    .timing_i     (u_mac.timing_i),
    .status_i     (u_ctrl.status_o),
    .event_i      (u_ctrl.event_o)
);
