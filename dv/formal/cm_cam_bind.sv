// =============================================================================
// cm_cam_bind.sv : attaches the CAM checker to every CAM instance
// =============================================================================

bind cm_mbist_cam cm_cam_props u_cam_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .mem_cfg_i   (mem_cfg_i),
    .cmp_i       (cmp_i),
    .inflight_i  (inflight_i),
    .credit_i    (credit_o),
    .rec_valid_i (rec_valid_o),
    .rec_ready_i (rec_ready_i),
    .rec_i       (rec_o),
    .busy_i      (busy_o),
    .used_i      (used_q),
    .open_i      (open_q),
    .head_i      (head_q),
    .bound_i     (bound_q),
    .tail_i      (tail_q),
    .order_i     (order_q),
    .key_i       (entry_key),
    .mask_i      (entry_mask),
    .tag_i       (u_tag_store.entry_data),
    .enter_i     (enter),
    .alloc_i     (alloc),
    .mark_i      (mark),
    .free_index_i(free_index)
);
