// =============================================================================
// cm_mbist_exp.sv : record formatting and nibble export stream
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_exp
  import cm_mbist_pkg::*;
(
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        [MEM_ID_W-1:0] mem_id_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the address split and the width of the entry matter here
    input  cm_mem_cfg_t                mem_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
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
  // Sizes
  // ===========================================================================
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned CODE_W = SYM_W + 2;
  localparam int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1);
  localparam int unsigned CHUNK_W = 2 + ADDR_W;
  localparam int unsigned CHUNK_LENGTH_W = $clog2(CHUNK_W + 1);
  localparam int unsigned NIBBLE_SHIFT = $clog2(NIBBLE_W);
  localparam int unsigned PACK_W = 24;
  localparam int unsigned PACK_NIBBLES = PACK_W / NIBBLE_W;
  localparam int unsigned FILL_W = $clog2(PACK_W + 1);
  localparam int unsigned NIBBLE_INDEX_W = $clog2(PACK_NIBBLES);
  localparam int unsigned ROW_BITS_W = 4;
  localparam int unsigned MARKER_HEAD_W = 1 + MEM_ID_W + BKG_W;
  localparam int unsigned MARKER_TAIL_W = ELEM_W + RPOS_W;

  `CM_STATIC_ASSERT(s_chunk_code, CHUNK_W >= CODE_W)
  `CM_STATIC_ASSERT(s_chunk_marker, CHUNK_W >= MARKER_HEAD_W && CHUNK_W >= MARKER_TAIL_W)
  `CM_STATIC_ASSERT(s_chunk_mask, CHUNK_W >= MAX_OPS)
  `CM_STATIC_ASSERT(s_pack_nibbles, PACK_NIBBLES * NIBBLE_W == PACK_W)
  `CM_STATIC_ASSERT(s_pack_room, PACK_W >= CHUNK_W + NIBBLE_W + 1)

  // ===========================================================================
  // Record fields
  // ===========================================================================
  logic [    ROW_BITS_W-1:0] row_bits;
  logic [         ROW_W-1:0] row_mask;
  logic [         COL_W-1:0] col_mask;
  logic [        ADDR_W-1:0] address_field;
  logic [       MAX_OPS-1:0] read_mask;
  logic [       CHUNK_W-1:0] head_chunk;
  logic [CHUNK_LENGTH_W-1:0] head_length;
  logic [       CHUNK_W-1:0] mask_chunk;
  logic [CHUNK_LENGTH_W-1:0] mask_length;
  logic [       CHUNK_W-1:0] marker_head_chunk;
  logic [       CHUNK_W-1:0] marker_tail_chunk;

  // Physical row in the low A-C bits, physical column above it
  assign row_bits          = mem_cfg_i.addr_bits - ROW_BITS_W'(mem_cfg_i.col_bits);
  assign row_mask          = ~(ROW_W'('1) << row_bits);
  assign col_mask          = ~(COL_W'('1) << mem_cfg_i.col_bits);
  assign address_field     = (rec_i.prow & row_mask) | (ADDR_W'(rec_i.pcol & col_mask) << row_bits);

  assign head_chunk        = {address_field, rec_i.partial, 1'b1};
  assign head_length       = CHUNK_LENGTH_W'(mem_cfg_i.addr_bits) + CHUNK_LENGTH_W'(2'd2);

  assign read_mask         = ~(MAX_OPS'('1) << (RCNT_W'(rec_i.rlast) + RCNT_W'(1'b1)));
  assign mask_chunk        = CHUNK_W'(rec_i.mask & read_mask);
  assign mask_length       = CHUNK_LENGTH_W'(rec_i.rlast) + CHUNK_LENGTH_W'(1'b1);

  assign marker_head_chunk = CHUNK_W'({rec_i.pass, mem_id_i, 1'b0});
  assign marker_tail_chunk = CHUNK_W'({rec_i.rlast, rec_i.elem});

  // ===========================================================================
  // Syndrome compressor
  // ===========================================================================
  logic                     code_valid;
  logic                     code_ready;
  logic [       CODE_W-1:0] code;
  logic [CODE_LENGTH_W-1:0] code_length;
  logic                     syn_valid;
  logic                     syn_ready;

  assign syn_index_o = rec_i.entry;

  cm_mbist_hsc #(
      .CODE_W       (CODE_W),
      .CODE_LENGTH_W(CODE_LENGTH_W)
  ) u_hsc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (abort_i),
      .width_i      (mem_cfg_i.width),
      .syn_valid_i  (syn_valid),
      .syn_ready_o  (syn_ready),
      .syn_i        (syn_i),
      .code_valid_o (code_valid),
      .code_ready_i (code_ready),
      .code_o       (code),
      .code_length_o(code_length)
  );

  // ===========================================================================
  // Record sequencing
  // ===========================================================================
  // One chunk per cycle into the chunk register: the marker in two chunks when
  // no group is open, then the record head, the read mask and one code per
  // symbol. A group_end token becomes a chunk of its own that closes the group.
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MARKER,
    ST_HEAD,
    ST_MASK,
    ST_SYMBOL
  } state_e;

  state_e                      state_q;
  state_e                      state_d;
  logic                        open_q;
  logic                        open_d;
  logic                        slot_free;
  logic                        emit;
  logic   [       CHUNK_W-1:0] emit_data;
  logic   [CHUNK_LENGTH_W-1:0] emit_length;
  logic                        emit_first;
  logic                        emit_end;
  logic                        item_done;

  always_comb begin
    state_d     = state_q;
    open_d      = open_q;
    emit        = 1'b0;
    emit_data   = '0;
    emit_length = '0;
    emit_first  = 1'b0;
    emit_end    = 1'b0;
    item_done   = 1'b0;
    syn_valid   = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (rec_valid_i && rec_i.group_end) begin
          // A token with no group open has nothing to close
          if (!open_q) begin
            item_done = 1'b1;
          end else if (slot_free) begin
            emit      = 1'b1;
            emit_end  = 1'b1;
            item_done = 1'b1;
            open_d    = 1'b0;
          end
        end else if (rec_valid_i && slot_free) begin
          emit = 1'b1;
          if (!open_q) begin
            emit_data   = marker_head_chunk;
            emit_length = CHUNK_LENGTH_W'(MARKER_HEAD_W);
            emit_first  = 1'b1;
            open_d      = 1'b1;
            state_d     = ST_MARKER;
          end else begin
            emit_data   = head_chunk;
            emit_length = head_length;
            state_d     = ST_MASK;
          end
        end
      end

      ST_MARKER: begin
        if (slot_free) begin
          emit        = 1'b1;
          emit_data   = marker_tail_chunk;
          emit_length = CHUNK_LENGTH_W'(MARKER_TAIL_W);
          state_d     = ST_HEAD;
        end
      end

      ST_HEAD: begin
        if (slot_free) begin
          emit        = 1'b1;
          emit_data   = head_chunk;
          emit_length = head_length;
          state_d     = ST_MASK;
        end
      end

      ST_MASK: begin
        if (slot_free) begin
          emit        = 1'b1;
          emit_data   = mask_chunk;
          emit_length = mask_length;
          state_d     = ST_SYMBOL;
        end
      end

      ST_SYMBOL: begin
        syn_valid   = 1'b1;
        emit        = code_valid && slot_free;
        emit_data   = CHUNK_W'(code);
        emit_length = CHUNK_LENGTH_W'(code_length);
        if (syn_ready) begin
          item_done = 1'b1;
          state_d   = ST_IDLE;
        end
      end
    endcase

    if (abort_i) begin
      state_d = ST_IDLE;
      open_d  = 1'b0;
    end
  end

  assign code_ready = slot_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      open_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      open_q  <= open_d;
    end
  end

  assign rec_ready_o  = rec_valid_i && item_done && !abort_i;
  assign ev_record_o  = rec_ready_o && !rec_i.group_end;
  assign ev_partial_o = ev_record_o && rec_i.partial;

  // ===========================================================================
  // Chunk register
  // ===========================================================================
  logic                      chunk_valid_q;
  logic [       CHUNK_W-1:0] chunk_data_q;
  logic [CHUNK_LENGTH_W-1:0] chunk_length_q;
  logic                      chunk_first_q;
  logic                      chunk_end_q;
  logic                      pack_take;

  assign slot_free = !chunk_valid_q || pack_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q  <= 1'b0;
      chunk_data_q   <= '0;
      chunk_length_q <= '0;
      chunk_first_q  <= 1'b0;
      chunk_end_q    <= 1'b0;
    end else if (abort_i) begin
      chunk_valid_q <= 1'b0;
    end else if (emit) begin
      chunk_valid_q  <= 1'b1;
      chunk_data_q   <= emit_data;
      chunk_length_q <= emit_length;
      chunk_first_q  <= emit_first;
      chunk_end_q    <= emit_end;
    end else if (pack_take) begin
      chunk_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Nibble packer
  // ===========================================================================
  // Bits at and above the fill level are always zero, so appending is an OR and
  // a group end pads by raising the fill level to the nibble boundary. The
  // nibble at the bottom is sent once a later bit of the same group is packed
  // or once it is marked last, so the final nibble of a group always waits for
  // the group_end token.
  logic [        PACK_W-1:0] pack_bits_q;
  logic [        PACK_W-1:0] pack_bits_d;
  logic [        FILL_W-1:0] pack_fill_q;
  logic [        FILL_W-1:0] pack_fill_d;
  logic [  PACK_NIBBLES-1:0] nibble_first_q;
  logic [  PACK_NIBBLES-1:0] nibble_first_d;
  logic [  PACK_NIBBLES-1:0] nibble_last_q;
  logic [  PACK_NIBBLES-1:0] nibble_last_d;
  logic [        FILL_W-1:0] fill_end;
  logic [NIBBLE_INDEX_W-1:0] end_nibble;
  logic [NIBBLE_INDEX_W-1:0] fill_nibble;
  logic                      fill_partial;
  logic [          FILL_W:0] fill_after;
  logic                      fire;

  assign fill_after   = (FILL_W + 1)'(pack_fill_q) + (FILL_W + 1)'(chunk_length_q);
  assign pack_take    = chunk_valid_q && (chunk_end_q || fill_after <= (FILL_W + 1)'(PACK_W));
  assign fill_nibble  = NIBBLE_INDEX_W'(pack_fill_q >> NIBBLE_SHIFT);
  assign fill_partial = |pack_fill_q[NIBBLE_SHIFT-1:0];
  assign fill_end     = (FILL_W'(fill_nibble) + FILL_W'(fill_partial)) << NIBBLE_SHIFT;
  assign end_nibble   = NIBBLE_INDEX_W'((pack_fill_q - FILL_W'(1'b1)) >> NIBBLE_SHIFT);

  assign exp_valid_o  = pack_fill_q > FILL_W'(NIBBLE_W) || nibble_last_q[0];
  assign exp_data_o   = pack_bits_q[NIBBLE_W-1:0];
  assign exp_first_o  = nibble_first_q[0];
  assign exp_last_o   = nibble_last_q[0];
  assign fire         = exp_valid_o && exp_ready_i;

  always_comb begin
    pack_bits_d    = pack_bits_q;
    pack_fill_d    = pack_fill_q;
    nibble_first_d = nibble_first_q;
    nibble_last_d  = nibble_last_q;

    // Append
    if (pack_take && chunk_end_q) begin
      pack_fill_d               = fill_end;
      nibble_last_d[end_nibble] = 1'b1;
    end else if (pack_take) begin
      pack_bits_d = pack_bits_q | (PACK_W'(chunk_data_q) << pack_fill_q);
      pack_fill_d = pack_fill_q + chunk_length_q;
      if (chunk_first_q) begin
        nibble_first_d[fill_nibble] = 1'b1;
      end
    end

    // Send
    if (fire) begin
      pack_bits_d    = pack_bits_d >> NIBBLE_W;
      pack_fill_d    = pack_fill_d - FILL_W'(NIBBLE_W);
      nibble_first_d = nibble_first_d >> 1;
      nibble_last_d  = nibble_last_d >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_bits_q    <= '0;
      pack_fill_q    <= '0;
      nibble_first_q <= '0;
      nibble_last_q  <= '0;
    end else if (abort_i) begin
      pack_bits_q    <= '0;
      pack_fill_q    <= '0;
      nibble_first_q <= '0;
      nibble_last_q  <= '0;
    end else begin
      pack_bits_q    <= pack_bits_d;
      pack_fill_q    <= pack_fill_d;
      nibble_first_q <= nibble_first_d;
      nibble_last_q  <= nibble_last_d;
    end
  end

  assign ev_group_o = fire && exp_last_o;
  assign busy_o     = rec_valid_i || chunk_valid_q || pack_fill_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Stream-side group state and group_end tokens not yet sent, for checks only
  logic              stream_open_q;
  logic [       1:0] ends_pending_q;
  logic [ BKG_W-1:0] group_pass_q;
  logic [ELEM_W-1:0] group_elem_q;
  logic              token_taken;
  logic              record_in_group;

  assign token_taken     = rec_ready_o && rec_i.group_end && open_q;
  assign record_in_group = rec_i.pass == group_pass_q && rec_i.elem == group_elem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q  <= 1'b0;
      ends_pending_q <= '0;
      group_pass_q   <= '0;
      group_elem_q   <= '0;
    end else if (abort_i) begin
      stream_open_q  <= 1'b0;
      ends_pending_q <= '0;
    end else begin
      if (fire && exp_first_o) begin
        stream_open_q <= 1'b1;
      end else if (fire && exp_last_o) begin
        stream_open_q <= 1'b0;
      end
      ends_pending_q <= ends_pending_q + 2'(token_taken) - 2'(fire && exp_last_o);
      if (emit && emit_first) begin
        group_pass_q <= rec_i.pass;
        group_elem_q <= rec_i.elem;
      end
    end
  end

  `CM_ASSERT_HANDSHAKE(a_exp, exp_valid_o, exp_ready_i || abort_i, {exp_data_o, exp_first_o,
                                                                    exp_last_o}, clk_i, rst_ni)
  `CM_ASSERT_HANDSHAKE(a_rec, rec_valid_i, rec_ready_o || abort_i, rec_i, clk_i, rst_ni)
  `CM_ASSERT(a_first_at_start, !(exp_valid_o && exp_first_o) || !stream_open_q, clk_i, rst_ni)
  `CM_ASSERT(a_valid_in_group, !exp_valid_o || stream_open_q || exp_first_o, clk_i, rst_ni)
  `CM_ASSERT(a_last_after_end, !(exp_valid_o && exp_last_o) || ends_pending_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_ends_bound, ends_pending_q <= 2'd2, clk_i, rst_ni)
  `CM_ASSERT(a_ready_with_valid, !rec_ready_o || rec_valid_i, clk_i, rst_ni)
  `CM_ASSERT(a_record_in_group, !(rec_valid_i && !rec_i.group_end && open_q) || record_in_group,
             clk_i, rst_ni)
  `CM_ASSERT(a_record_held, state_q == ST_IDLE || rec_valid_i || abort_i, clk_i, rst_ni)
  `CM_ASSERT(a_flags_valid, exp_valid_o || !(exp_first_o || exp_last_o), clk_i, rst_ni)
  `CM_ASSERT(a_fill_bound, pack_fill_q <= FILL_W'(PACK_W), clk_i, rst_ni)
  `CM_ASSERT(a_marker_aligned,
             !(pack_take && chunk_first_q) || pack_fill_q[NIBBLE_SHIFT-1:0] == '0, clk_i, rst_ni)
  `CM_ASSERT(a_end_after_bits, !(pack_take && chunk_end_q) || pack_fill_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_open_busy, !open_q || busy_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_exp_valid_known, exp_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_rec_ready_known, rec_ready_o, clk_i, rst_ni)
  `CM_COVER(c_stall_mid_group, exp_valid_o && !exp_ready_i && !exp_last_o, clk_i, rst_ni)
  `CM_COVER(c_abort_mid_group, abort_i && stream_open_q, clk_i, rst_ni)
  `CM_COVER(c_group_end, ev_group_o, clk_i, rst_ni)
  `CM_COVER(c_back_to_back_groups, fire && exp_last_o && nibble_first_q[1], clk_i, rst_ni)
`endif

endmodule
