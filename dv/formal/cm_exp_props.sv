// =============================================================================
// cm_exp_props.sv : exporter checker for proofs and simulation
// =============================================================================

`include "cm_assert.svh"

// Every property is one expression over registered state, so that Yosys takes
// it. The assumptions are what the CAM guarantees on the record port; in
// simulation they are checked like assertions.
module cm_exp_props
  import cm_mbist_pkg::*;
#(
    // Widest memory held to the tight bound of the progress proof
    parameter  int unsigned PROVED_WIDTH = 128,
    localparam int unsigned WAIT_W       = 8
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    // Unit ports
    input logic        [MEM_ID_W-1:0] mem_id_i,
    input cm_mem_cfg_t                mem_cfg_i,
    input logic                       rec_valid_i,
    input logic                       rec_ready_i,
    input cm_cam_rec_t                rec_i,
    input logic                       abort_i,
    input logic                       exp_valid_i,
    input logic                       exp_ready_i,
    input logic        [         3:0] exp_data_i,
    input logic                       exp_first_i,
    input logic                       exp_last_i,
    input logic                       busy_i
);

  // ===========================================================================
  // Events
  // ===========================================================================
  logic fire;
  logic fire_last;
  logic record_taken;
  logic token_taken;
  logic cfg_legal;

  assign fire = exp_valid_i && exp_ready_i;
  assign fire_last = fire && exp_last_i;
  assign record_taken = rec_ready_i && !rec_i.group_end;
  assign token_taken = rec_ready_i && rec_i.group_end;

  assign cfg_legal    = (mem_cfg_i.addr_bits >= 4'd8) && (mem_cfg_i.addr_bits <= 4'd14)
                     && (mem_cfg_i.width >= WIDTH_W'(SYM_W))
                     && (mem_cfg_i.width <= WIDTH_W'(DATA_W));

  // ===========================================================================
  // Bounds
  // ===========================================================================
  // Cycles a record may wait, and a closed group may wait for its last nibble,
  // while the stream is ready in every cycle. The tight bound is the one the
  // progress proof establishes for memories up to PROVED_WIDTH bits. A raw
  // symbol code is 10 bits and the stream takes 4 bits a cycle, so every
  // symbol past the first adds two and a half cycles. Wider memories are held
  // to the specified bound T(W), the time to send a group marker and a longest
  // record of the width at one nibble per cycle.
  localparam int unsigned REC_WAIT_BASE = 11;
  localparam int unsigned SYMBOL_HALF_CYCLES = 5;
  localparam int unsigned END_WAIT_MAX = 5;

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned MARKER_BITS = 1 + MEM_ID_W + BKG_W + ELEM_W + RPOS_W;
  localparam int unsigned HEAD_BITS = 2 + ADDR_W + MAX_OPS;
  localparam int unsigned CODE_BITS = SYM_W + 2;
  localparam int unsigned SYMBOLS_MAX = (DATA_W + SYM_W - 1) / SYM_W;
  localparam int unsigned REC_WAIT_MAX = (MARKER_BITS + HEAD_BITS + CODE_BITS * SYMBOLS_MAX
                                          + NIBBLE_W - 1) / NIBBLE_W;
  localparam int unsigned SPEC_W = $clog2(
      MARKER_BITS + HEAD_BITS + CODE_BITS * SYMBOLS_MAX + NIBBLE_W
  );

  // The saturating wait counter must be able to pass the widest bound
  `CM_STATIC_ASSERT(s_wait_width, REC_WAIT_MAX + 1 < 2 ** WAIT_W)

  logic [WAIT_W-1:0] symbols;
  logic              proved;
  logic [WAIT_W-1:0] tight_limit;
  logic [SPEC_W-1:0] spec_bits;
  logic [WAIT_W-1:0] spec_limit;
  logic [WAIT_W-1:0] rec_wait_limit;

  assign symbols = WAIT_W'((mem_cfg_i.width + WIDTH_W'(SYM_W - 1)) >> $clog2(SYM_W));
  assign proved = mem_cfg_i.width <= WIDTH_W'(PROVED_WIDTH);
  assign tight_limit = WAIT_W'(REC_WAIT_BASE)
                     + ((WAIT_W'(SYMBOL_HALF_CYCLES) * (symbols - WAIT_W'(1'b1))
                         + WAIT_W'(1'b1)) >> 1);
  assign spec_bits = SPEC_W'(MARKER_BITS + HEAD_BITS + NIBBLE_W - 1)
                   + SPEC_W'(CODE_BITS) * SPEC_W'(symbols);
  assign spec_limit = WAIT_W'(spec_bits >> $clog2(NIBBLE_W));
  assign rec_wait_limit = proved ? tight_limit : spec_limit;

  // ===========================================================================
  // History
  // ===========================================================================
  logic                       rec_hold_q;
  cm_cam_rec_t                held_rec_q;
  logic                       busy_prev_q;
  cm_mem_cfg_t                cfg_prev_q;
  logic        [MEM_ID_W-1:0] mem_id_prev_q;
  logic                       exp_hold_q;
  logic        [         5:0] held_nibble_q;
  logic                       group_taken_q;
  logic                       stream_open_q;
  logic        [         1:0] ends_pending_q;
  logic        [  WAIT_W-1:0] rec_wait_q;
  logic        [  WAIT_W-1:0] end_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_hold_q     <= 1'b0;
      held_rec_q     <= '0;
      busy_prev_q    <= 1'b0;
      cfg_prev_q     <= '0;
      mem_id_prev_q  <= '0;
      exp_hold_q     <= 1'b0;
      held_nibble_q  <= '0;
      group_taken_q  <= 1'b0;
      stream_open_q  <= 1'b0;
      ends_pending_q <= '0;
      rec_wait_q     <= '0;
      end_wait_q     <= '0;
    end else begin
      held_rec_q    <= rec_i;
      busy_prev_q   <= busy_i;
      cfg_prev_q    <= mem_cfg_i;
      mem_id_prev_q <= mem_id_i;
      held_nibble_q <= {exp_data_i, exp_first_i, exp_last_i};

      if (abort_i) begin
        rec_hold_q     <= 1'b0;
        exp_hold_q     <= 1'b0;
        group_taken_q  <= 1'b0;
        stream_open_q  <= 1'b0;
        ends_pending_q <= '0;
        rec_wait_q     <= '0;
        end_wait_q     <= '0;
      end else begin
        rec_hold_q <= rec_valid_i && !rec_ready_i;
        exp_hold_q <= exp_valid_i && !exp_ready_i;

        // Record side groups
        if (record_taken) begin
          group_taken_q <= 1'b1;
        end else if (token_taken) begin
          group_taken_q <= 1'b0;
        end

        // Stream side groups
        if (fire) begin
          stream_open_q <= (stream_open_q || exp_first_i) && !exp_last_i;
        end

        ends_pending_q <= ends_pending_q + 2'(token_taken && group_taken_q) - 2'(fire_last);

        // Waits while the stream is ready
        if (rec_valid_i && !rec_ready_i && exp_ready_i) begin
          rec_wait_q <= rec_wait_q + WAIT_W'(rec_wait_q != '1);
        end else begin
          rec_wait_q <= '0;
        end

        if ((ends_pending_q != '0) && !fire_last && exp_ready_i) begin
          end_wait_q <= end_wait_q + WAIT_W'(end_wait_q != '1);
        end else begin
          end_wait_q <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  // The CAM holds its offer until it is taken or aborted
  m_rec_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !rec_hold_q || (rec_valid_i && (rec_i == held_rec_q)));

  // The memory changes only after a quiet cycle, and is a legal one while
  // records flow
  m_cfg_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_prev_q || ((mem_cfg_i == cfg_prev_q) && (mem_id_i == mem_id_prev_q)));

  m_cfg_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rec_valid_i || cfg_legal);

  // ===========================================================================
  // Bounded progress
  // ===========================================================================
  a_rec_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_wait_q <= rec_wait_limit);

  a_end_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_wait_q <= WAIT_W'(END_WAIT_MAX));

  // ===========================================================================
  // Stream framing
  // ===========================================================================
  a_exp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !exp_hold_q || (exp_valid_i && ({exp_data_i, exp_first_i, exp_last_i} == held_nibble_q)));

  a_first_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(exp_valid_i && exp_first_i) || !stream_open_q);

  a_valid_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !exp_valid_i || stream_open_q || exp_first_i);

  a_last_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(exp_valid_i && exp_last_i) || (ends_pending_q != '0));

  a_ends_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ends_pending_q <= 2'd2);

  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_ready_i || rec_valid_i);

`ifndef FORMAL
  // Simulation twin in sequence form
  a_exp_hold_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exp_valid_i && !exp_ready_i && !abort_i |=> exp_valid_i && $stable(
      {exp_data_i, exp_first_i, exp_last_i}
  ));
`endif

endmodule
