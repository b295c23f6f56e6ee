// =============================================================================
// cm_exp_formal.sv : formal top of the exporter
// =============================================================================

module cm_exp_formal
  import cm_mbist_pkg::*;
#(
    // Widest memory of the proof
    parameter int unsigned WIDTH_MAX = DATA_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [MEM_ID_W-1:0] mem_id_i,
    input  cm_mem_cfg_t                mem_cfg_i,
    input  logic                       rec_valid_i,
    output logic                       rec_ready_o,
    input  cm_cam_rec_t                rec_i,
    output logic        [  CAM_AW-1:0] syn_index_o,
    input  logic        [  DATA_W-1:0] syn_i,
    input  logic                       abort_i,
    output logic                       exp_valid_o,
    input  logic                       exp_ready_i,
    output logic        [         3:0] exp_data_o,
    output logic                       exp_first_o,
    output logic                       exp_last_o,
    output logic                       ev_record_o,
    output logic                       ev_partial_o,
    output logic                       ev_group_o,
    output logic                       busy_o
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

  // Records flow only for memories up to the width of the proof
  m_width :
  assume property (@(posedge clk_i) !rec_valid_i || (mem_cfg_i.width <= WIDTH_W'(WIDTH_MAX)));

  // ===========================================================================
  // Unit
  // ===========================================================================
  // The syndrome is free in every cycle, so the bounds hold for any symbol
  // mix. The checker is bound into the unit.
  cm_mbist_exp u_exp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mem_id_i    (mem_id_i),
      .mem_cfg_i   (mem_cfg_i),
      .rec_valid_i (rec_valid_i),
      .rec_ready_o (rec_ready_o),
      .rec_i       (rec_i),
      .syn_index_o (syn_index_o),
      .syn_i       (syn_i),
      .abort_i     (abort_i),
      .exp_valid_o (exp_valid_o),
      .exp_ready_i (exp_ready_i),
      .exp_data_o  (exp_data_o),
      .exp_first_o (exp_first_o),
      .exp_last_o  (exp_last_o),
      .ev_record_o (ev_record_o),
      .ev_partial_o(ev_partial_o),
      .ev_group_o  (ev_group_o),
      .busy_o      (busy_o)
  );

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The waits reach their bounds, for every symbol count of the proof
  for (genvar n = 1; n <= (WIDTH_MAX + SYM_W - 1) / SYM_W; n++) begin : g_symbols
    c_rec_wait_max :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_exp.u_exp_props.symbols == 8'(unsigned'(n)))
      && (u_exp.u_exp_props.rec_wait_q == u_exp.u_exp_props.rec_wait_limit));
  end

  c_end_wait_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_exp.u_exp_props.end_wait_q == 8'(u_exp.u_exp_props.END_WAIT_MAX));

  c_abort_in_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i && u_exp.u_exp_props.stream_open_q && exp_valid_o && !exp_ready_i);

endmodule
