// =============================================================================
// cm_fuse_mac_props.sv : macro sequencer pulse safety checker
// =============================================================================

// Every property reads the sequencer's ports only and is one expression over
// registered state, so that Yosys takes it. The timing that a pulse or a
// setup must meet is the one in force in the cycle before its rise, where the
// sequencer decides it.
module cm_fuse_mac_props
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS = FUSE_BITS,
    localparam int unsigned BIT_AW     = unsigned'($clog2(ARRAY_BITS)),
    localparam int unsigned WORD_AW    = BIT_AW - WORD_BIT_W
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          rst_pin_ni,
    input cm_fuse_timing_t               timing_i,
    input logic                          supply_ok_i,
    input logic                          req_valid_i,
    input logic                          req_ready_i,
    input cm_fuse_mac_op_e               req_op_i,
    input logic            [WORD_AW-1:0] req_word_i,
    input logic            [ WORD_W-1:0] req_mask_i,
    input logic                          done_i,
    input logic            [   BIT_AW:0] window_lo_i,
    input logic            [   BIT_AW:0] window_hi_i,
    input logic            [ BIT_AW-1:0] fuse_addr_i,
    input logic                          fuse_read_i,
    input logic                          fuse_pgm_en_i,
    input logic                          fuse_pulse_i
);

  localparam int unsigned AGE_W = T_PGM_W + 1;

  // ===========================================================================
  // Monitors
  // ===========================================================================
  logic               accept;
  logic               in_range;
  logic [T_PGM_W-1:0] pulse_cycles;
  logic [T_PGM_W-1:0] setup_cycles;

  assign accept       = req_valid_i && req_ready_i;
  assign in_range     = {1'b0, fuse_addr_i} >= window_lo_i && {1'b0, fuse_addr_i} < window_hi_i;
  assign pulse_cycles = timing_i.pulse | T_PGM_W'(timing_i.pulse == '0);
  assign setup_cycles = timing_i.setup | T_PGM_W'(timing_i.setup == '0);

  logic               pulse_prev_q;
  logic               enable_prev_q;
  logic               inside_prev_q;
  logic               supply_prev_q;
  logic [ BIT_AW-1:0] addr_prev_q;
  logic [T_PGM_W-1:0] pulse_cycles_prev_q;
  logic [T_PGM_W-1:0] setup_cycles_prev_q;
  logic [T_PGM_W-1:0] pulse_need_q;
  logic [T_PGM_W-1:0] setup_need_q;
  logic [  AGE_W-1:0] pulse_age_q;
  logic [  AGE_W-1:0] enable_age_q;
  logic               program_open_q;
  logic [WORD_AW-1:0] op_word_q;
  logic [ WORD_W-1:0] op_mask_q;

  logic               pulse_rise;
  logic               pulse_fall;
  logic               enable_rise;

  assign pulse_rise  = fuse_pulse_i && !pulse_prev_q;
  assign pulse_fall  = !fuse_pulse_i && pulse_prev_q;
  assign enable_rise = fuse_pgm_en_i && !enable_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_prev_q        <= 1'b0;
      enable_prev_q       <= 1'b0;
      inside_prev_q       <= 1'b0;
      supply_prev_q       <= 1'b0;
      addr_prev_q         <= '0;
      pulse_cycles_prev_q <= T_PGM_W'(1'b1);
      setup_cycles_prev_q <= T_PGM_W'(1'b1);
      pulse_need_q        <= T_PGM_W'(1'b1);
      setup_need_q        <= T_PGM_W'(1'b1);
      pulse_age_q         <= '0;
      enable_age_q        <= '0;
      program_open_q      <= 1'b0;
      op_word_q           <= '0;
      op_mask_q           <= '0;
    end else begin
      pulse_prev_q        <= fuse_pulse_i;
      enable_prev_q       <= fuse_pgm_en_i;
      inside_prev_q       <= in_range;
      supply_prev_q       <= supply_ok_i;
      addr_prev_q         <= fuse_addr_i;
      pulse_cycles_prev_q <= pulse_cycles;
      setup_cycles_prev_q <= setup_cycles;
      pulse_age_q         <= fuse_pulse_i ? pulse_age_q + AGE_W'(pulse_age_q != '1) : '0;
      enable_age_q        <= fuse_pgm_en_i ? enable_age_q + AGE_W'(enable_age_q != '1) : '0;
      if (pulse_rise) begin
        pulse_need_q <= pulse_cycles_prev_q;
      end
      if (enable_rise) begin
        setup_need_q <= setup_cycles_prev_q;
      end

      // Program operation from its acceptance to its done
      if (accept) begin
        program_open_q <= req_op_i == MAC_PROGRAM;
        op_word_q      <= req_word_i;
        op_mask_q      <= req_mask_i;
      end else if (done_i) begin
        program_open_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Pulse rules
  // ===========================================================================
  logic pulse_word;
  logic pulse_bit;

  assign pulse_word = fuse_addr_i[BIT_AW-1:WORD_BIT_W] == op_word_q;
  assign pulse_bit  = op_mask_q[fuse_addr_i[WORD_BIT_W-1:0]];

  // Only in a program operation, to a bit that the request asked for and that
  // lay in the requester's range in the decision cycle, with supply good
  a_mac_pulse_in_program :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fuse_pulse_i || (program_open_q && !done_i))
  else $error("%m: a_mac_pulse_in_program failed");

  a_mac_pulse_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fuse_pulse_i || (pulse_word && pulse_bit))
  else $error("%m: a_mac_pulse_requested failed");

  a_mac_pulse_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse_rise || inside_prev_q)
  else $error("%m: a_mac_pulse_in_range failed");

  a_mac_pulse_supply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse_rise || supply_prev_q)
  else $error("%m: a_mac_pulse_supply failed");

  a_mac_pulse_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fuse_pulse_i || fuse_addr_i == addr_prev_q)
  else $error("%m: a_mac_pulse_address failed");

  // Program enable held for its setup before the rise, and all through
  a_mac_pulse_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fuse_pulse_i || fuse_pgm_en_i)
  else $error("%m: a_mac_pulse_enabled failed");

  a_mac_pulse_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pulse_rise || (enable_prev_q && enable_age_q >= AGE_W'(setup_need_q)))
  else $error("%m: a_mac_pulse_setup failed");

  // Exactly the programmed width, unless the reset pin cuts it
  a_mac_pulse_width_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fuse_pulse_i || pulse_age_q < AGE_W'(pulse_need_q))
  else $error("%m: a_mac_pulse_width_max failed");

  a_mac_pulse_width_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pulse_fall && rst_pin_ni) || pulse_age_q == AGE_W'(pulse_need_q))
  else $error("%m: a_mac_pulse_width_min failed");

  // Quiet in reset; checked in reset as well
  a_mac_quiet_in_reset :
  assert property (@(posedge clk_i)
    (rst_ni && rst_pin_ni) || !(fuse_pulse_i || fuse_pgm_en_i || fuse_read_i))
  else $error("%m: a_mac_quiet_in_reset failed");

endmodule
