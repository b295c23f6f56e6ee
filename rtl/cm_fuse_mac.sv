// =============================================================================
// cm_fuse_mac.sv : fuse macro sequencer
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_mac
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS = FUSE_BITS,
    localparam int unsigned BIT_AW     = unsigned'($clog2(ARRAY_BITS)),
    localparam int unsigned WORD_AW    = BIT_AW - WORD_BIT_W
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic rst_pin_ni,

    input cm_fuse_timing_t timing_i,
    input logic            supply_ok_i,

    // One word operation at a time
    input  logic                              req_valid_i,
    output logic                              req_ready_o,
    input  cm_fuse_mac_op_e                   req_op_i,
    input  logic                [WORD_AW-1:0] req_word_i,
    input  logic                [ WORD_W-1:0] req_mask_i,
    output logic                              done_o,
    output cm_fuse_mac_result_e               result_o,
    output logic                [ WORD_W-1:0] rdata_o,
    input  logic                              stop_i,

    // Bits that may be pulsed, [lo, hi)
    input logic [BIT_AW:0] window_lo_i,
    input logic [BIT_AW:0] window_hi_i,

    output logic pgm_on_o,
    output logic ev_pulse_o,
    output logic ev_retry_o,

    // Fuse macro
    output logic [BIT_AW-1:0] fuse_addr_o,
    output logic              fuse_read_o,
    output logic              fuse_margin_o,
    output logic              fuse_pgm_en_o,
    output logic              fuse_pulse_o,
    input  logic [WORD_W-1:0] fuse_rdata_i
);

  `CM_STATIC_ASSERT(s_array_words, BIT_AW > WORD_BIT_W)

  // ===========================================================================
  // Effective timing
  // ===========================================================================
  // A zero count acts as one
  logic [T_READ_W-1:0] read_cycles;
  logic [ T_PGM_W-1:0] pulse_cycles;
  logic [ T_PGM_W-1:0] setup_cycles;
  logic [ LIMIT_W-1:0] pulse_limit;

  assign read_cycles  = timing_i.read | T_READ_W'(timing_i.read == '0);
  assign pulse_cycles = timing_i.pulse | T_PGM_W'(timing_i.pulse == '0);
  assign setup_cycles = timing_i.setup | T_PGM_W'(timing_i.setup == '0);
  assign pulse_limit  = timing_i.pulse_limit | LIMIT_W'(timing_i.pulse_limit == '0);

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // A program operation runs rounds of one margin read (READ, CHECK) and one
  // pulse for each bit that still reads 0 (PICK, START, PULSE). The shared
  // counter times the setup in SETUP, the pulse in PULSE and otherwise the
  // hold after the setup or the last pulse, which runs on through later reads.
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_CHECK,
    ST_PICK,
    ST_START,
    ST_PULSE,
    ST_SETUP,
    ST_HOLD
  } state_e;

  state_e                               state_q;
  state_e                               state_d;
  logic                                 program_q;
  logic                                 program_d;
  logic                                 strobe_q;
  logic                                 strobe_d;
  logic                                 pulse_q;
  logic                                 pulse_d;
  logic                                 first_q;
  logic                                 first_d;
  logic                                 pgm_en_q;
  logic                                 pgm_en_d;
  logic                                 margin_q;
  logic                                 margin_d;
  logic                [    BIT_AW-1:0] addr_q;
  logic                [    BIT_AW-1:0] addr_d;
  logic                [    WORD_W-1:0] mask_q;
  logic                [    WORD_W-1:0] mask_d;
  logic                [    WORD_W-1:0] pending_q;
  logic                [    WORD_W-1:0] pending_d;
  logic                [   LIMIT_W-1:0] round_q;
  logic                [   LIMIT_W-1:0] round_d;
  logic                [  T_READ_W-1:0] read_count_q;
  logic                [  T_READ_W-1:0] read_count_d;
  logic                [   T_PGM_W-1:0] count_q;
  logic                [   T_PGM_W-1:0] count_d;
  logic                                 done_q;
  logic                                 done_d;
  logic                                 bypass_q;
  logic                                 bypass_d;
  cm_fuse_mac_result_e                  result_q;
  cm_fuse_mac_result_e                  result_d;
  logic                [    WORD_W-1:0] rdata_q;
  logic                                 capture;

  logic                                 accept;
  logic                                 in_window;
  logic                                 pulse_go;
  logic                [    WORD_W-1:0] unset;
  logic                [WORD_BIT_W-1:0] pick_bit;

  assign req_ready_o = state_q == ST_IDLE;
  assign accept      = req_valid_i && req_ready_o;

  // Pulse checks
  assign in_window   = ({1'b0, addr_q} >= window_lo_i) && ({1'b0, addr_q} < window_hi_i);
  assign pulse_go    = supply_ok_i && !stop_i && pgm_en_q && in_window;

  // Mask bits that the margin read found unset
  assign unset       = mask_q & ~fuse_rdata_i;

  // Lowest bit still to pulse in this round
  always_comb begin
    pick_bit = '0;
    for (int unsigned b = WORD_W; b > 0; b--) begin
      if (pending_q[b-1]) begin
        pick_bit = WORD_BIT_W'(b - 1);
      end
    end
  end

  always_comb begin
    state_d      = state_q;
    program_d    = program_q;
    strobe_d     = strobe_q;
    pulse_d      = pulse_q;
    first_d      = 1'b0;
    pgm_en_d     = pgm_en_q;
    margin_d     = margin_q;
    addr_d       = addr_q;
    mask_d       = mask_q;
    pending_d    = pending_q;
    round_d      = round_q;
    read_count_d = read_count_q - T_READ_W'(read_count_q != '0);
    count_d      = count_q - T_PGM_W'(count_q != '0);
    done_d       = 1'b0;
    bypass_d     = 1'b0;
    result_d     = result_q;
    capture      = bypass_q;

    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          case (req_op_i)
            MAC_READ, MAC_MARGIN, MAC_PROGRAM: begin
              addr_d       = {req_word_i, WORD_BIT_W'(0)};
              margin_d     = req_op_i != MAC_READ;
              program_d    = req_op_i == MAC_PROGRAM;
              mask_d       = req_mask_i;
              pending_d    = '0;
              round_d      = '0;
              strobe_d     = 1'b1;
              read_count_d = read_cycles;
              state_d      = ST_READ;
            end

            MAC_ENABLE: begin
              if (pgm_en_q) begin
                done_d   = 1'b1;
                result_d = MAC_DONE;
              end else begin
                pgm_en_d = 1'b1;
                count_d  = setup_cycles;
                state_d  = ST_SETUP;
              end
            end

            MAC_DISABLE: begin
              if (pgm_en_q) begin
                state_d = ST_HOLD;
              end else begin
                done_d   = 1'b1;
                result_d = MAC_DONE;
              end
            end

            default: begin
              done_d   = 1'b1;
              result_d = MAC_DONE;
            end
          endcase
        end
      end

      // Strobe
      ST_READ: begin
        if (read_count_q == T_READ_W'(1'b1)) begin
          strobe_d = 1'b0;
          if (program_q) begin
            state_d = ST_CHECK;
          end else begin
            done_d   = 1'b1;
            bypass_d = 1'b1;
            result_d = MAC_DONE;
            state_d  = ST_IDLE;
          end
        end
      end

      // Verify
      ST_CHECK: begin
        if (unset == '0 || round_q >= pulse_limit) begin
          done_d   = 1'b1;
          capture  = 1'b1;
          result_d = (unset == '0) ? MAC_DONE : MAC_FAIL;
          state_d  = ST_IDLE;
        end else begin
          pending_d = unset;
          round_d   = round_q + LIMIT_W'(1'b1);
          state_d   = ST_PICK;
        end
      end

      // Next bit of the round, or the margin read that ends it
      ST_PICK: begin
        if (pending_q == '0) begin
          addr_d[WORD_BIT_W-1:0] = '0;
          strobe_d               = 1'b1;
          read_count_d           = read_cycles;
          state_d                = ST_READ;
        end else begin
          addr_d[WORD_BIT_W-1:0] = pick_bit;
          pending_d[pick_bit]    = 1'b0;
          state_d                = ST_START;
        end
      end

      // The pulse is decided here, a cycle ahead of its rise, with the bit
      // address already on the macro. The pulse then comes from its flop
      // alone, so that no input can glitch or shorten it.
      ST_START: begin
        if (pulse_go) begin
          pulse_d = 1'b1;
          first_d = 1'b1;
          count_d = pulse_cycles;
          state_d = ST_PULSE;
        end else begin
          done_d  = 1'b1;
          state_d = ST_IDLE;
          if (!supply_ok_i) begin
            result_d = MAC_NO_SUPPLY;
          end else if (stop_i) begin
            result_d = MAC_STOPPED;
          end else begin
            result_d = MAC_FAIL;
          end
        end
      end

      ST_PULSE: begin
        if (count_q == T_PGM_W'(1'b1)) begin
          pulse_d = 1'b0;
          count_d = timing_i.hold;
          state_d = ST_PICK;
        end
      end

      ST_SETUP: begin
        if (count_q == T_PGM_W'(1'b1)) begin
          count_d  = timing_i.hold;
          done_d   = 1'b1;
          result_d = MAC_DONE;
          state_d  = ST_IDLE;
        end
      end

      // The count is 1 in the last hold cycle, and enable is low from the
      // cycle after it
      ST_HOLD: begin
        if (count_q[T_PGM_W-1:1] == '0) begin
          pgm_en_d = 1'b0;
          done_d   = 1'b1;
          result_d = MAC_DONE;
          state_d  = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      program_q    <= 1'b0;
      strobe_q     <= 1'b0;
      pulse_q      <= 1'b0;
      first_q      <= 1'b0;
      pgm_en_q     <= 1'b0;
      margin_q     <= 1'b0;
      addr_q       <= '0;
      mask_q       <= '0;
      pending_q    <= '0;
      round_q      <= '0;
      read_count_q <= '0;
      count_q      <= '0;
      done_q       <= 1'b0;
      bypass_q     <= 1'b0;
      result_q     <= MAC_DONE;
      rdata_q      <= '0;
    end else begin
      state_q      <= state_d;
      program_q    <= program_d;
      strobe_q     <= strobe_d;
      pulse_q      <= pulse_d;
      first_q      <= first_d;
      pgm_en_q     <= pgm_en_d;
      margin_q     <= margin_d;
      addr_q       <= addr_d;
      mask_q       <= mask_d;
      pending_q    <= pending_d;
      round_q      <= round_d;
      read_count_q <= read_count_d;
      count_q      <= count_d;
      done_q       <= done_d;
      bypass_q     <= bypass_d;
      result_q     <= result_d;
      if (capture) begin
        rdata_q <= fuse_rdata_i;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // A read ends in the cycle after its strobe, while the macro still drives
  // the word, so the next read may start one cycle later
  assign done_o        = done_q;
  assign result_o      = result_q;
  assign rdata_o       = bypass_q ? fuse_rdata_i : rdata_q;

  assign pgm_on_o      = pgm_en_q;
  assign ev_pulse_o    = first_q;
  assign ev_retry_o    = first_q && (round_q > LIMIT_W'(1'b1));

  // Strobe, pulse and enable fall with the reset pin
  assign fuse_addr_o   = addr_q;
  assign fuse_margin_o = margin_q;
  assign fuse_read_o   = rst_pin_ni && strobe_q;
  assign fuse_pulse_o  = rst_pin_ni && pulse_q;
  assign fuse_pgm_en_o = rst_pin_ni && pgm_en_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Strobe, pulse and enable history with the widths in force when each
  // started, for the macro rules only
  localparam int unsigned SINCE_W = T_PGM_W + 1;

  logic                strobe_prev_q;
  logic                pulse_prev_q;
  logic                pgm_en_prev_q;
  logic                supply_prev_q;
  logic                stop_prev_q;
  logic                inside_prev_q;
  logic [  BIT_AW-1:0] addr_prev_q;
  logic                margin_prev_q;
  logic [T_READ_W-1:0] strobe_age_q;
  logic [T_READ_W-1:0] strobe_width_q;
  logic [ T_PGM_W-1:0] pulse_age_q;
  logic [ T_PGM_W-1:0] pulse_width_q;
  logic [ T_PGM_W-1:0] enable_age_q;
  logic [ T_PGM_W-1:0] setup_width_q;
  logic [ SINCE_W-1:0] since_pulse_q;
  logic [ T_PGM_W-1:0] hold_width_q;
  logic [ SINCE_W-1:0] since_setup_q;
  logic [ T_PGM_W-1:0] setup_hold_q;
  logic                pulsed_q;
  logic                open_q;
  logic                pulse_inside;
  logic                setup_end;

  assign pulse_inside = {1'b0, fuse_addr_o} >= window_lo_i && {1'b0, fuse_addr_o} < window_hi_i;
  assign setup_end = pgm_en_q && SINCE_W'(enable_age_q) + SINCE_W'(1'b1) == SINCE_W'(setup_width_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_prev_q  <= 1'b0;
      pulse_prev_q   <= 1'b0;
      pgm_en_prev_q  <= 1'b0;
      supply_prev_q  <= 1'b0;
      stop_prev_q    <= 1'b0;
      inside_prev_q  <= 1'b0;
      addr_prev_q    <= '0;
      margin_prev_q  <= 1'b0;
      strobe_age_q   <= '0;
      strobe_width_q <= '0;
      pulse_age_q    <= '0;
      pulse_width_q  <= '0;
      enable_age_q   <= '0;
      setup_width_q  <= '0;
      since_pulse_q  <= '0;
      hold_width_q   <= '0;
      since_setup_q  <= '0;
      setup_hold_q   <= '0;
      pulsed_q       <= 1'b0;
      open_q         <= 1'b0;
    end else begin
      strobe_prev_q <= strobe_q;
      pulse_prev_q  <= pulse_q;
      pgm_en_prev_q <= pgm_en_q;
      supply_prev_q <= supply_ok_i;
      stop_prev_q   <= stop_i;
      inside_prev_q <= pulse_inside;
      addr_prev_q   <= fuse_addr_o;
      margin_prev_q <= fuse_margin_o;
      strobe_age_q  <= strobe_q ? strobe_age_q + T_READ_W'(1'b1) : '0;
      pulse_age_q   <= pulse_q ? pulse_age_q + T_PGM_W'(1'b1) : '0;
      enable_age_q  <= pgm_en_q ? enable_age_q + T_PGM_W'(enable_age_q != '1) : '0;
      since_pulse_q <= pulse_q ? SINCE_W'(1'b1) : since_pulse_q + SINCE_W'(since_pulse_q != '1);
      pulsed_q      <= pgm_en_q && (pulsed_q || pulse_q);
      open_q        <= accept || (open_q && !done_q);
      if (strobe_d && !strobe_q) begin
        strobe_width_q <= read_cycles;
      end
      if (pulse_d && !pulse_q) begin
        pulse_width_q <= pulse_cycles;
      end
      if (pgm_en_d && !pgm_en_q) begin
        setup_width_q <= setup_cycles;
      end
      if (pulse_q) begin
        hold_width_q <= timing_i.hold;
      end

      // Hold after the last setup cycle
      if (!pgm_en_q) begin
        since_setup_q <= '0;
      end else if (setup_end) begin
        since_setup_q <= SINCE_W'(1'b1);
        setup_hold_q  <= timing_i.hold;
      end else if (since_setup_q != '0) begin
        since_setup_q <= since_setup_q + SINCE_W'(since_setup_q != '1);
      end
    end
  end

  // Hold after a setup with no pulse, counted from the last setup cycle
  logic [T_PGM_W+1:0] setup_hold_total;
  logic [T_PGM_W+1:0] setup_hold_span;
  logic               setup_hold_over;
  logic               setup_hold_kept;

  assign setup_hold_total = (T_PGM_W + 2)'(count_q) + (T_PGM_W + 2)'(since_setup_q);
  assign setup_hold_span  = (T_PGM_W + 2)'(setup_hold_q) + (T_PGM_W + 2)'(1'b1);
  assign setup_hold_over  = since_setup_q > SINCE_W'(setup_hold_q);
  assign setup_hold_kept  = (count_q == '0) ? setup_hold_over : setup_hold_total == setup_hold_span;

  // Request offered and not taken in the previous cycle
  logic                          req_wait_q;
  cm_fuse_mac_op_e               req_op_q;
  logic            [WORD_AW-1:0] req_word_q;
  logic            [ WORD_W-1:0] req_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= 1'b0;
      req_op_q   <= MAC_READ;
      req_word_q <= '0;
      req_mask_q <= '0;
    end else begin
      req_wait_q <= req_valid_i && !req_ready_o;
      req_op_q   <= req_op_i;
      req_word_q <= req_word_i;
      req_mask_q <= req_mask_i;
    end
  end

  // Edges and running totals
  logic               rise_strobe;
  logic               fall_strobe;
  logic               rise_pulse;
  logic               fall_pulse;
  logic               fall_enable;
  logic               target_held;
  logic               request_held;
  logic [ T_READ_W:0] strobe_total;
  logic [  T_PGM_W:0] pulse_total;
  logic [  T_PGM_W:0] setup_total;
  logic [T_PGM_W+1:0] hold_total;
  logic [T_PGM_W+1:0] hold_span;
  logic               hold_over;
  logic               hold_kept;

  assign rise_strobe  = strobe_q && !strobe_prev_q;
  assign fall_strobe  = !strobe_q && strobe_prev_q;
  assign rise_pulse   = pulse_q && !pulse_prev_q;
  assign fall_pulse   = !pulse_q && pulse_prev_q;
  assign fall_enable  = !pgm_en_q && pgm_en_prev_q;
  assign target_held  = fuse_addr_o == addr_prev_q && fuse_margin_o == margin_prev_q;
  assign request_held = {req_op_i, req_word_i, req_mask_i} == {req_op_q, req_word_q, req_mask_q};

  assign strobe_total = (T_READ_W + 1)'(read_count_q) + (T_READ_W + 1)'(strobe_age_q);
  assign pulse_total  = (T_PGM_W + 1)'(count_q) + (T_PGM_W + 1)'(pulse_age_q);
  assign setup_total  = (T_PGM_W + 1)'(count_q) + (T_PGM_W + 1)'(enable_age_q);
  assign hold_total   = (T_PGM_W + 2)'(count_q) + (T_PGM_W + 2)'(since_pulse_q);
  assign hold_span    = (T_PGM_W + 2)'(hold_width_q) + (T_PGM_W + 2)'(1'b1);
  assign hold_over    = since_pulse_q > SINCE_W'(hold_width_q);
  assign hold_kept    = (count_q == '0) ? hold_over : hold_total == hold_span;

  // Macro rules. Each is one expression over registered state and the inputs,
  // so that the same text serves the formal proofs. The checks of a pulse
  // look at the cycle before its rise, where the decision is made.
  `CM_ASSERT(a_strobe_width_max, !strobe_q || strobe_age_q < strobe_width_q, clk_i, rst_ni)
  `CM_ASSERT(a_strobe_width_min, !fall_strobe || strobe_age_q == strobe_width_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_width_max, !pulse_q || pulse_age_q < pulse_width_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_width_min, !fall_pulse || pulse_age_q == pulse_width_q, clk_i, rst_ni)
  `CM_ASSERT(a_read_word, !strobe_q || fuse_addr_o[WORD_BIT_W-1:0] == '0, clk_i, rst_ni)
  `CM_ASSERT(a_read_stable, !(strobe_q && strobe_prev_q) || target_held, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_stable, !pulse_q || target_held, clk_i, rst_ni)
  `CM_ASSERT(a_strobe_pulse_apart, !(strobe_q && pulse_q), clk_i, rst_ni)
  `CM_ASSERT(a_strobe_gap, !rise_strobe || !pulse_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_gap, !rise_pulse || !strobe_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_enabled, !pulse_q || pgm_en_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_enabled_before, !rise_pulse || pgm_en_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_setup, !rise_pulse || enable_age_q >= setup_width_q, clk_i, rst_ni)
  `CM_ASSERT(a_enable_hold, !(fall_enable && pulsed_q) || hold_over, clk_i, rst_ni)
  `CM_ASSERT(a_enable_setup_hold, !(fall_enable && !pulsed_q) || setup_hold_over, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_supply, !rise_pulse || supply_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_stop, !rise_pulse || !stop_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_window, !rise_pulse || inside_prev_q, clk_i, rst_ni)
  `CM_ASSERT(a_pulse_masked, !rise_pulse || (program_q && mask_q[fuse_addr_o[WORD_BIT_W-1:0]]),
             clk_i, rst_ni)
  `CM_ASSERT(a_pulse_event, ev_pulse_o == rise_pulse, clk_i, rst_ni)
  `CM_ASSERT(a_pin_gate, rst_pin_ni || !(fuse_read_o || fuse_pulse_o || fuse_pgm_en_o), clk_i,
             rst_ni)
  `CM_ASSERT(a_quiet_in_reset, rst_ni || !(fuse_read_o || fuse_pulse_o || fuse_pgm_en_o), clk_i,
             rst_pin_ni)

  // Counters against the observed history, the induction steps of the rules
  `CM_ASSERT(a_strobe_state, strobe_q == (state_q == ST_READ), clk_i, rst_ni)
  `CM_ASSERT(a_pulse_state, pulse_q == (state_q == ST_PULSE), clk_i, rst_ni)
  `CM_ASSERT(a_enable_state, pgm_en_q || !(state_q inside {ST_SETUP, ST_HOLD}), clk_i, rst_ni)
  `CM_ASSERT(a_strobe_count, !strobe_q || strobe_total == (T_READ_W + 1)'(strobe_width_q), clk_i,
             rst_ni)
  `CM_ASSERT(a_pulse_count, !pulse_q || pulse_total == (T_PGM_W + 1)'(pulse_width_q), clk_i, rst_ni)
  `CM_ASSERT(a_pulse_running, !pulse_q || count_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_setup_count, state_q != ST_SETUP || setup_total == (T_PGM_W + 1)'(setup_width_q),
             clk_i, rst_ni)
  `CM_ASSERT(a_setup_running, state_q != ST_SETUP || count_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_setup_done, !pgm_en_q || state_q == ST_SETUP || enable_age_q >= setup_width_q,
             clk_i, rst_ni)
  `CM_ASSERT(a_hold_count, !(pgm_en_q && pulsed_q && !pulse_q) || hold_kept, clk_i, rst_ni)
  `CM_ASSERT(a_setup_unpulsed, state_q != ST_SETUP || !pulsed_q, clk_i, rst_ni)
  `CM_ASSERT(a_setup_since, !pgm_en_q || state_q == ST_SETUP || since_setup_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_setup_hold_count,
             !(pgm_en_q && !pulsed_q && !pulse_q && state_q != ST_SETUP) || setup_hold_kept, clk_i,
             rst_ni)
  `CM_ASSERT(a_pending_masked, (pending_q & ~mask_q) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_start_masked, state_q != ST_START || mask_q[fuse_addr_o[WORD_BIT_W-1:0]], clk_i,
             rst_ni)
  `CM_ASSERT(a_program_state,
             program_q || !(state_q inside {ST_CHECK, ST_PICK, ST_START, ST_PULSE}), clk_i, rst_ni)
  `CM_ASSERT(a_done_once, !done_q || open_q, clk_i, rst_ni)
  `CM_ASSERT(a_done_idle, !done_q || state_q == ST_IDLE, clk_i, rst_ni)
  `CM_ASSERT(a_busy_open, state_q == ST_IDLE || open_q, clk_i, rst_ni)

  // Caller rules; the macro rules above hold without them
  `CM_ASSERT(a_req_stable, !req_wait_q || (req_valid_i && request_held), clk_i, rst_ni)
  `CM_ASSERT(
      a_op_known,
      !accept || req_op_i inside {MAC_READ, MAC_MARGIN, MAC_ENABLE, MAC_PROGRAM, MAC_DISABLE},
      clk_i, rst_ni)
  `CM_ASSERT(a_program_enabled, !(accept && req_op_i == MAC_PROGRAM) || pgm_en_q, clk_i, rst_ni)
  `CM_ASSERT(a_mask_in_window, state_q != ST_START || in_window, clk_i, rst_ni)

`ifndef FORMAL
  // Simulation twins and value checks that Yosys does not take
  `CM_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, {req_op_i, req_word_i, req_mask_i}, clk_i,
                       rst_ni)
  `CM_ASSERT_KNOWN(a_req_valid_known, req_valid_i, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_read_known, fuse_read_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_pulse_known, fuse_pulse_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_pgm_en_known, fuse_pgm_en_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_supply_known, supply_ok_i, clk_i, rst_ni)
  `CM_ASSERT(a_rdata_known, !done_o || !$isunknown(rdata_o), clk_i, rst_ni)
`endif

  // Coverage
  `CM_COVER(c_retry, ev_retry_o, clk_i, rst_ni)
  `CM_COVER(c_fail, done_o && result_o == MAC_FAIL, clk_i, rst_ni)
  `CM_COVER(c_no_supply, done_o && result_o == MAC_NO_SUPPLY, clk_i, rst_ni)
  `CM_COVER(c_stopped, done_o && result_o == MAC_STOPPED, clk_i, rst_ni)
  `CM_COVER(c_supply_lost_at_rise, rise_pulse && !supply_ok_i, clk_i, rst_ni)
  `CM_COVER(c_hold_wait, state_q == ST_HOLD && count_q > T_PGM_W'(1'b1), clk_i, rst_ni)
  `CM_COVER(c_setup_hold_wait, state_q == ST_HOLD && !pulsed_q && count_q > T_PGM_W'(1'b1), clk_i,
            rst_ni)
  `CM_COVER(c_enable_again, accept && req_op_i == MAC_ENABLE && pgm_en_q, clk_i, rst_ni)
  `CM_COVER(c_read_back_to_back, accept && bypass_q, clk_i, rst_ni)
  `CM_COVER(c_round_of_several, rise_pulse && pending_q != '0, clk_i, rst_ni)
`endif

endmodule
