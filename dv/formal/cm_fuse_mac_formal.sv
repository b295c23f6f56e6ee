// =============================================================================
// cm_fuse_mac_formal.sv : formal top of the macro sequencer
// =============================================================================

module cm_fuse_mac_formal
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS = 64,
    localparam int unsigned BIT_AW     = unsigned'($clog2(ARRAY_BITS)),
    localparam int unsigned WORD_AW    = BIT_AW - WORD_BIT_W
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              rst_pin_ni,
    input  cm_fuse_timing_t                   timing_i,
    input  logic                              supply_ok_i,
    input  logic                              req_valid_i,
    output logic                              req_ready_o,
    input  cm_fuse_mac_op_e                   req_op_i,
    input  logic                [WORD_AW-1:0] req_word_i,
    input  logic                [ WORD_W-1:0] req_mask_i,
    output logic                              done_o,
    output cm_fuse_mac_result_e               result_o,
    output logic                [ WORD_W-1:0] rdata_o,
    input  logic                              stop_i,
    input  logic                [   BIT_AW:0] window_lo_i,
    input  logic                [   BIT_AW:0] window_hi_i,
    output logic                              pgm_on_o,
    output logic                              ev_pulse_o,
    output logic                              ev_retry_o,
    output logic                [ BIT_AW-1:0] fuse_addr_o,
    output logic                              fuse_read_o,
    output logic                              fuse_margin_o,
    output logic                              fuse_pgm_en_o,
    output logic                              fuse_pulse_o,
    input  logic                [ WORD_W-1:0] fuse_rdata_i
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

  // The top level closes the output gate with the reset pin at once, and
  // opens it only after the internal reset, which follows the pin by two
  // flops, has reset the sequencer
  logic cut_q = 1'b0;

  always_ff @(posedge clk_i) begin
    cut_q <= (cut_q || !rst_pin_ni) && rst_ni;
  end

  m_gate_until_reset :
  assume property (@(posedge clk_i) !cut_q || !rst_pin_ni || !rst_ni);

  // ===========================================================================
  // Unit
  // ===========================================================================
  // Timing, supply, stop, window and read data are free in every cycle. The
  // caller rules of the sequencer's own assertions become assumptions.
  cm_fuse_mac #(
      .ARRAY_BITS(ARRAY_BITS)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_pin_ni   (rst_pin_ni),
      .timing_i     (timing_i),
      .supply_ok_i  (supply_ok_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_op_i     (req_op_i),
      .req_word_i   (req_word_i),
      .req_mask_i   (req_mask_i),
      .done_o       (done_o),
      .result_o     (result_o),
      .rdata_o      (rdata_o),
      .stop_i       (stop_i),
      .window_lo_i  (window_lo_i),
      .window_hi_i  (window_hi_i),
      .pgm_on_o     (pgm_on_o),
      .ev_pulse_o   (ev_pulse_o),
      .ev_retry_o   (ev_retry_o),
      .fuse_addr_o  (fuse_addr_o),
      .fuse_read_o  (fuse_read_o),
      .fuse_margin_o(fuse_margin_o),
      .fuse_pgm_en_o(fuse_pgm_en_o),
      .fuse_pulse_o (fuse_pulse_o),
      .fuse_rdata_i (fuse_rdata_i)
  );

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // The checker watches the gated outputs and the sequencer its flops. Until
  // the reset pin closes the gate, both histories agree.
  logic agree;
  logic in_program;

  assign agree = rst_ni && !cut_q;
  // Sequencer states READ, CHECK, PICK, START and PULSE by their codes
  assign in_program = (u_mac.state_q inside {3'd2, 3'd3, 3'd4, 3'd5})
                   || (u_mac.state_q == 3'd1 && u_mac.program_q);

  h_pulse_prev :
  assert property (@(posedge clk_i) !agree || u_mac.u_mac_props.pulse_prev_q == u_mac.pulse_prev_q);

  h_enable_prev :
  assert property (@(posedge clk_i)
    !agree || u_mac.u_mac_props.enable_prev_q == u_mac.pgm_en_prev_q);

  h_pulse_age :
  assert property (@(posedge clk_i)
    !agree || u_mac.u_mac_props.pulse_age_q == 17'(u_mac.pulse_age_q));

  h_enable_age :
  assert property (@(posedge clk_i)
    !agree || ((u_mac.enable_age_q == '1) ? u_mac.u_mac_props.enable_age_q >= 17'(u_mac.enable_age_q)
                                          : u_mac.u_mac_props.enable_age_q == 17'(u_mac.enable_age_q)));

  h_need_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_mac.u_mac_props.pulse_need_q != '0 && u_mac.u_mac_props.setup_need_q != '0
    && u_mac.u_mac_props.pulse_cycles_prev_q != '0 && u_mac.u_mac_props.setup_cycles_prev_q != '0);

  h_pulse_need :
  assert property (@(posedge clk_i)
    !agree || !(u_mac.pulse_q && u_mac.pulse_prev_q) || u_mac.u_mac_props.pulse_need_q == u_mac.pulse_width_q);

  h_pulse_need_next :
  assert property (@(posedge clk_i)
    !agree || !(u_mac.pulse_q && !u_mac.pulse_prev_q)
    || u_mac.u_mac_props.pulse_cycles_prev_q == u_mac.pulse_width_q);

  h_setup_need :
  assert property (@(posedge clk_i)
    !agree || !(u_mac.pgm_en_q && u_mac.pgm_en_prev_q) || u_mac.u_mac_props.setup_need_q == u_mac.setup_width_q);

  h_setup_need_next :
  assert property (@(posedge clk_i)
    !agree || !(u_mac.pgm_en_q && !u_mac.pgm_en_prev_q)
    || u_mac.u_mac_props.setup_cycles_prev_q == u_mac.setup_width_q);

  h_program_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_program || u_mac.u_mac_props.program_open_q);

  h_program_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_program || (u_mac.u_mac_props.op_word_q == u_mac.addr_q[BIT_AW-1:WORD_BIT_W]
                    && u_mac.u_mac_props.op_mask_q == u_mac.mask_q));

  h_history :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_mac.u_mac_props.addr_prev_q == u_mac.addr_prev_q
    && u_mac.u_mac_props.supply_prev_q == u_mac.supply_prev_q
    && u_mac.u_mac_props.inside_prev_q == u_mac.inside_prev_q);

  // ===========================================================================
  // Reach
  // ===========================================================================
  c_pulse_after_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ev_retry_o && fuse_pulse_o);

  c_pulse_cut_by_pin :
  cover property (@(posedge clk_i) u_mac.u_mac_props.pulse_prev_q && !rst_pin_ni);

endmodule
