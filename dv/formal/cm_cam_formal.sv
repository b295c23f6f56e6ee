// =============================================================================
// cm_cam_formal.sv : formal top of the syndrome CAM
// =============================================================================

module cm_cam_formal
  import cm_mbist_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         active_i,
    input  cm_mem_cfg_t                  mem_cfg_i,
    input  cm_cmp_out_t                  cmp_i,
    input  logic        [INFLIGHT_W-1:0] inflight_i,
    output logic                         credit_o,
    input  logic                         abort_i,
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output cm_cam_rec_t                  rec_o,
    input  logic        [    CAM_AW-1:0] syn_index_i,
    output logic        [    DATA_W-1:0] syn_o,
    output logic                         busy_o
);

  // ===========================================================================
  // Start in reset
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  m_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // ===========================================================================
  // Unit
  // ===========================================================================
  // The checker is bound into the unit. The syndrome store is not observed,
  // so the proof drops it.
  cm_mbist_cam u_cam (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (active_i),
      .mem_cfg_i  (mem_cfg_i),
      .cmp_i      (cmp_i),
      .inflight_i (inflight_i),
      .credit_o   (credit_o),
      .abort_i    (abort_i),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_o      (rec_o),
      .syn_index_i(syn_index_i),
      .syn_o      (syn_o),
      .busy_o     (busy_o)
  );

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The assumptions leave the corner cases reachable
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_cam.u_cam_props.used_count == 5'(CAM_DEPTH));

  c_partial_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_cam.alloc && (u_cam.u_cam_props.open_count == u_cam.u_cam_props.open_limit));

  c_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_cam.enter && !u_cam.alloc);

  c_credit_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !credit_o && (inflight_i != '0));

  c_pop_when_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_cam.u_cam_props.pop_record && (u_cam.u_cam_props.used_count == 5'(CAM_DEPTH)));

  c_mark_many_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_cam.mark && (u_cam.u_cam_props.open_count >= 5'd4));

  c_group_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && rec_o.group_end && rec_ready_i);

  c_tracked_export :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_cam.u_cam_props.track_pop && (u_cam.u_cam_props.used_count >= 5'd4));

  c_abort_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i && (u_cam.u_cam_props.used_count != '0) && rec_valid_o && !rec_ready_i);

endmodule
