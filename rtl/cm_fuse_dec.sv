// =============================================================================
// cm_fuse_dec.sv : session decoder, CRC pass and record pass
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_dec
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter  cm_fuse_table_t FUSE_TABLE = cm_fuse_chip_pkg::CHIP_FUSE_TABLE,
    parameter  int unsigned    ARRAY_BITS = FUSE_BITS,
    localparam int unsigned    BIT_AW     = unsigned'($clog2(ARRAY_BITS)),
    localparam int unsigned    WORD_AW    = BIT_AW - WORD_BIT_W
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic test_en_i,

    // One pass over the session at pos_i, len_i bits
    input  logic              start_i,
    input  logic              records_i,
    input  logic [BIT_AW-1:0] pos_i,
    input  logic [ LEN_W-1:0] len_i,
    output logic              done_o,
    output logic              crc_ok_o,
    output logic              format_err_o,

    // Word reads through the macro sequencer, one outstanding
    output logic               rd_valid_o,
    input  logic               rd_ready_i,
    output logic [WORD_AW-1:0] rd_word_o,
    input  logic               rd_done_i,
    input  logic [ WORD_W-1:0] rd_data_i,

    // Records of the record pass, canonical values
    output logic                      rec_valid_o,
    output logic       [MEM_ID_W-1:0] rec_mem_o,
    output cm_repair_t                rec_value_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned FETCH_W = LEN_W + 1 - WORD_BIT_W;
  localparam int unsigned FIELD_BIT_W = 4;
  localparam int unsigned HEADER_WORDS = HEADER_W / WORD_W;

  `CM_STATIC_ASSERT(s_array_words, ARRAY_BITS >= 64 && (1 << BIT_AW) == ARRAY_BITS)
  `CM_STATIC_ASSERT(s_header_words, HEADER_WORDS * WORD_W == HEADER_W)
  `CM_STATIC_ASSERT(s_field_bits,
                    (1 << FIELD_BIT_W) >= HEADER_W && (1 << FIELD_BIT_W) > REPAIR_ROW_W)

  // The CRC pass reads the header and then the rest of the session, the
  // record pass the records between the header and the CRC field
  typedef enum logic [2:0] {
    FLD_HEADER,
    FLD_REST,
    FLD_ID,
    FLD_MASK,
    FLD_ROW0,
    FLD_ROW1,
    FLD_IO0,
    FLD_IO1
  } field_e;

  // ===========================================================================
  // Pass start
  // ===========================================================================
  logic [  LEN_W-1:0] left_start;
  logic [WORD_AW-1:0] word_start;

  assign left_start = records_i ? len_i - LEN_W'(MIN_DATA_LEN) : len_i;
  assign word_start = pos_i[BIT_AW-1:WORD_BIT_W] + (records_i ? WORD_AW'(HEADER_WORDS) : '0);

  // ===========================================================================
  // Word buffer
  // ===========================================================================
  // Two words: the one being consumed and the next, so a read overlaps the
  // consumption of the previous word.
  logic                  busy_q;
  logic                  stop_q;
  logic [    WORD_W-1:0] word_q;
  logic                  word_valid_q;
  logic [    WORD_W-1:0] next_q;
  logic                  next_valid_q;
  logic                  pending_q;
  logic                  hold_q;
  logic [   WORD_AW-1:0] rd_word_q;
  logic [WORD_BIT_W-1:0] index_q;
  logic [     LEN_W-1:0] left_q;
  logic                  take;
  logic                  word_used;
  logic                  word_load;
  logic                  next_load;
  logic                  in_bit;
  logic                  rd_take;
  logic                  short;
  logic                  rd_again;
  logic [       LEN_W:0] span;

  // The pass reads while the bits left run past the buffered word, which
  // consumption does not change. A read asked for before the pass stopped is
  // still given to the sequencer.
  assign span = (LEN_W + 1)'(left_q) + (LEN_W + 1)'(index_q);
  assign short = word_valid_q ? span > (LEN_W + 1)'(WORD_W) : left_q != '0;
  assign rd_valid_o = busy_q
                   && (rd_again || (!pending_q && !next_valid_q && short && (!stop_q || hold_q)));
  assign rd_word_o = rd_word_q;
  assign rd_take = rd_valid_o && rd_ready_i;
  assign in_bit = word_q[index_q];
  assign word_used = take && index_q == WORD_BIT_W'(WORD_W - 1);
  assign next_load = rd_done_i && word_valid_q && !word_used;
  assign word_load = rd_done_i && !next_load;

  // The next read goes out in the cycle the last is done when the word read
  // goes to the front of the buffer and the bits left run past it. The macro
  // sequencer is idle then and takes it at once.
  assign rd_again = rd_done_i && word_load && !stop_q
                 && (word_used ? left_q > LEN_W'(WORD_W + 1) : span > (LEN_W + 1)'(WORD_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      pending_q    <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      hold_q <= rd_valid_o && !rd_ready_i;

      if (rd_take) begin
        pending_q <= 1'b1;
      end else if (rd_done_i) begin
        pending_q <= 1'b0;
      end

      if (next_load) begin
        next_valid_q <= 1'b1;
      end else if (word_load) begin
        word_valid_q <= 1'b1;
      end else if (word_used) begin
        word_valid_q <= next_valid_q;
        next_valid_q <= 1'b0;
      end

      if (start_i) begin
        word_valid_q <= 1'b0;
        next_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Record fields
  // ===========================================================================
  logic                                             records_q;
  field_e                                           field_q;
  logic         [FIELD_BIT_W-1:0]                   bit_q;
  logic         [   MEM_ID_W-1:0]                   id_q;
  logic         [ REC_MASK_W-1:0]                   mask_q;
  logic         [            1:0][REPAIR_ROW_W-1:0] row_q;
  logic         [            1:0][ REPAIR_IO_W-1:0] io_q;
  cm_fuse_cfg_t                                     cfg;
  logic         [FIELD_BIT_W-1:0]                   last_bit;
  logic         [ REC_MASK_W-1:0]                   mask_d;
  logic         [ REC_MASK_W-1:0]                   use_mask;
  logic         [ REC_MASK_W-1:0]                   later_fields;
  field_e                                           next_field;

  assign cfg = FUSE_TABLE[id_q];

  always_comb begin
    unique case (field_q)
      FLD_ID:               last_bit = FIELD_BIT_W'(MEM_ID_W - 1);
      FLD_MASK:             last_bit = FIELD_BIT_W'(REC_MASK_W - 1);
      FLD_ROW0, FLD_ROW1:   last_bit = cfg.row_bits - FIELD_BIT_W'(1'b1);
      FLD_IO0, FLD_IO1:     last_bit = cfg.io_bits - FIELD_BIT_W'(1'b1);
      FLD_HEADER, FLD_REST: last_bit = FIELD_BIT_W'(HEADER_W - 1);
    endcase
  end

  // The mask shifts in from the top, so its last bit decides the next field
  // in the cycle it is read
  assign mask_d = {in_bit, mask_q[REC_MASK_W-1:1]};

  always_comb begin
    use_mask = field_q == FLD_MASK ? mask_d : mask_q;

    unique case (field_q)
      FLD_MASK: later_fields = 4'b1111;
      FLD_ROW0: later_fields = 4'b1110;
      FLD_ROW1: later_fields = 4'b1100;
      FLD_IO0: later_fields = 4'b1000;
      FLD_HEADER, FLD_REST, FLD_ID, FLD_IO1: later_fields = 4'b0000;
    endcase
    later_fields = later_fields & use_mask;

    if (later_fields[USE_ROW0]) begin
      next_field = FLD_ROW0;
    end else if (later_fields[USE_ROW1]) begin
      next_field = FLD_ROW1;
    end else if (later_fields[USE_IO0]) begin
      next_field = FLD_IO0;
    end else if (later_fields[USE_IO1]) begin
      next_field = FLD_IO1;
    end else begin
      next_field = FLD_ID;
    end
  end

  // ===========================================================================
  // Field sequencer
  // ===========================================================================
  logic [CRC_W-1:0] crc_q;
  logic             err_q;
  logic             done_q;
  logic             rec_valid_q;
  logic             finish;
  logic             fail;
  logic             field_end;
  logic             crc_take;

  // Bits run out inside a record when the record meets the CRC field, which
  // also covers fewer than 9 bits left before it
  always_comb begin
    take   = 1'b0;
    finish = 1'b0;
    fail   = 1'b0;
    if (busy_q && !stop_q) begin
      if (left_q == '0) begin
        finish = 1'b1;
        fail   = records_q && !(field_q == FLD_ID && bit_q == '0);
      end else if (field_q == FLD_MASK && !cfg.present) begin
        finish = 1'b1;
        fail   = 1'b1;
      end else begin
        take = word_valid_q;
      end
    end
  end

  assign field_end = take && field_q != FLD_REST && bit_q == last_bit;
  assign crc_take     = take && !records_q && !(field_q == FLD_HEADER && bit_q == FIELD_BIT_W'(VOID_POS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      stop_q      <= 1'b0;
      records_q   <= 1'b0;
      field_q     <= FLD_HEADER;
      err_q       <= 1'b0;
      done_q      <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      rec_valid_q <= 1'b0;

      if (field_end) begin
        unique case (field_q)
          FLD_HEADER: field_q <= FLD_REST;
          FLD_ID:     field_q <= FLD_MASK;
          FLD_REST:   field_q <= FLD_REST;
          FLD_MASK, FLD_ROW0, FLD_ROW1, FLD_IO0, FLD_IO1: begin
            field_q     <= next_field;
            rec_valid_q <= next_field == FLD_ID;
          end
        endcase
      end

      if (finish) begin
        stop_q <= 1'b1;
        err_q  <= fail;
      end

      if (stop_q && !rd_valid_o && !pending_q) begin
        busy_q <= 1'b0;
        stop_q <= 1'b0;
        done_q <= 1'b1;
      end

      if (start_i) begin
        busy_q    <= 1'b1;
        stop_q    <= 1'b0;
        records_q <= records_i;
        field_q   <= records_i ? FLD_ID : FLD_HEADER;
        err_q     <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Gated registers
  // ===========================================================================
  // A pass start shares the gates of the cursors and the CRC. The decoder is
  // idle then, so the start never meets a step.
  logic word_clk;
  logic next_clk;
  logic fetch_clk;
  logic cursor_clk;
  logic crc_clk;
  logic id_clk;
  logic mask_clk;
  logic [1:0] row_clk;
  logic [1:0] io_clk;

  cm_clk_gate u_word_clk_gate (
      .clk_i    (clk_i),
      .en_i     (word_load || word_used),
      .test_en_i(test_en_i),
      .clk_o    (word_clk)
  );

  cm_clk_gate u_next_clk_gate (
      .clk_i    (clk_i),
      .en_i     (next_load),
      .test_en_i(test_en_i),
      .clk_o    (next_clk)
  );

  cm_clk_gate u_fetch_clk_gate (
      .clk_i    (clk_i),
      .en_i     (rd_take || start_i),
      .test_en_i(test_en_i),
      .clk_o    (fetch_clk)
  );

  cm_clk_gate u_cursor_clk_gate (
      .clk_i    (clk_i),
      .en_i     (take || start_i),
      .test_en_i(test_en_i),
      .clk_o    (cursor_clk)
  );

  cm_clk_gate u_crc_clk_gate (
      .clk_i    (clk_i),
      .en_i     (crc_take || start_i),
      .test_en_i(test_en_i),
      .clk_o    (crc_clk)
  );

  // Word buffer
  always_ff @(posedge word_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_load ? rd_data_i : next_q;
    end
  end

  always_ff @(posedge next_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= rd_data_i;
    end
  end

  // Read address
  always_ff @(posedge fetch_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q <= '0;
    end else if (start_i) begin
      rd_word_q <= word_start;
    end else begin
      rd_word_q <= rd_word_q + WORD_AW'(1'b1);
    end
  end

  // Bit cursors
  always_ff @(posedge cursor_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      bit_q   <= '0;
      left_q  <= '0;
    end else if (start_i) begin
      index_q <= pos_i[WORD_BIT_W-1:0];
      bit_q   <= '0;
      left_q  <= left_start;
    end else begin
      index_q <= index_q + WORD_BIT_W'(1'b1);
      bit_q   <= field_end ? '0 : bit_q + FIELD_BIT_W'(1'b1);
      left_q  <= left_q - LEN_W'(1'b1);
    end
  end

  always_ff @(posedge crc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else if (start_i) begin
      crc_q <= CRC_INIT;
    end else begin
      crc_q <= {crc_q[CRC_W-2:0], 1'b0} ^ ((in_bit ^ crc_q[CRC_W-1]) ? CRC_POLY : '0);
    end
  end

  // ===========================================================================
  // Record value
  // ===========================================================================
  // ID and mask shift in from the top. A field bit clears the bits above it,
  // so each field ends cleared above the memory's width, and the first ID bit
  // clears every field, which leaves the fields of an empty mask at zero.
  logic                    clear;
  logic                    field_bit;
  logic [REPAIR_ROW_W-1:0] at_bit;
  logic [REPAIR_ROW_W-1:0] past_bit;
  logic [REPAIR_ROW_W-1:0] bit_value;

  assign clear     = field_q == FLD_ID && bit_q == '0;
  assign field_bit = in_bit && field_q != FLD_ID;

  for (genvar b = 0; b < REPAIR_ROW_W; b++) begin : g_bit
    assign at_bit[b]    = bit_q == FIELD_BIT_W'(unsigned'(b));
    assign past_bit[b]  = bit_q > FIELD_BIT_W'(unsigned'(b));
    assign bit_value[b] = at_bit[b] && field_bit;
  end

  cm_clk_gate u_id_clk_gate (
      .clk_i    (clk_i),
      .en_i     (take && field_q == FLD_ID),
      .test_en_i(test_en_i),
      .clk_o    (id_clk)
  );

  cm_clk_gate u_mask_clk_gate (
      .clk_i    (clk_i),
      .en_i     (take && field_q == FLD_MASK),
      .test_en_i(test_en_i),
      .clk_o    (mask_clk)
  );

  always_ff @(posedge id_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q <= '0;
    end else begin
      id_q <= {in_bit, id_q[MEM_ID_W-1:1]};
    end
  end

  always_ff @(posedge mask_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_d;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_field
    logic [REPAIR_ROW_W-1:0] field_row_q;
    logic [ REPAIR_IO_W-1:0] field_io_q;

    cm_clk_gate u_row_clk_gate (
        .clk_i    (clk_i),
        .en_i     (take && (clear || field_q == (i == 0 ? FLD_ROW0 : FLD_ROW1))),
        .test_en_i(test_en_i),
        .clk_o    (row_clk[i])
    );

    cm_clk_gate u_io_clk_gate (
        .clk_i    (clk_i),
        .en_i     (take && (clear || field_q == (i == 0 ? FLD_IO0 : FLD_IO1))),
        .test_en_i(test_en_i),
        .clk_o    (io_clk[i])
    );

    always_ff @(posedge row_clk[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        field_row_q <= '0;
      end else begin
        field_row_q <= (field_row_q & past_bit) | (bit_value & ~past_bit);
      end
    end

    always_ff @(posedge io_clk[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        field_io_q <= '0;
      end else begin
        field_io_q <= (field_io_q & past_bit[REPAIR_IO_W-1:0])
                    | (bit_value[REPAIR_IO_W-1:0] & ~past_bit[REPAIR_IO_W-1:0]);
      end
    end

    assign row_q[i] = field_row_q;
    assign io_q[i]  = field_io_q;
  end

  always_comb begin
    rec_value_o        = '0;
    rec_value_o.row_en = mask_q[USE_ROW1:USE_ROW0];
    rec_value_o.io_en  = mask_q[USE_IO1:USE_IO0];
    rec_value_o.row    = row_q;
    rec_value_o.io_pos = io_q;
  end

  assign done_o       = done_q;
  assign crc_ok_o     = crc_q == '0;
  assign format_err_o = err_q;
  assign rec_valid_o  = rec_valid_q;
  assign rec_mem_o    = id_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Word range of the running pass and the words it must read, for checks only
  logic [BIT_AW:0] first_bit_q;
  logic [BIT_AW:0] end_bit_q;
  logic [BIT_AW:0] read_bit;
  logic [FETCH_W-1:0] fetch_start;
  logic [FETCH_W-1:0] fetch_q;

  assign read_bit = {1'b0, rd_word_o, WORD_BIT_W'(0)};
  assign fetch_start = left_start == '0 ? '0 : FETCH_W'(((LEN_W + 1)'(left_start)
                     + (LEN_W + 1)'(pos_i[WORD_BIT_W-1:0]) + (LEN_W + 1)'(WORD_W - 1)) >> WORD_BIT_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_bit_q <= '0;
      end_bit_q   <= '0;
      fetch_q     <= '0;
    end else if (start_i) begin
      first_bit_q <= (BIT_AW + 1)'(pos_i) + (records_i ? (BIT_AW + 1)'(HEADER_W) : '0);
      end_bit_q   <= (BIT_AW + 1)'(pos_i) + (BIT_AW + 1)'(len_i)
                   - (records_i ? (BIT_AW + 1)'(CRC_W) : '0);
      fetch_q <= fetch_start;
    end else if (rd_take) begin
      fetch_q <= fetch_q - FETCH_W'(1'b1);
    end
  end

  `CM_ASSERT_HANDSHAKE(a_rd, rd_valid_o, rd_ready_i, rd_word_o, clk_i, rst_ni)
  `CM_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `CM_ASSERT(
      a_start_session,
      start_i |-> len_i >= LEN_W'(MIN_DATA_LEN) && (BIT_AW + 1)'(pos_i) + (BIT_AW + 1)'(len_i) <= (BIT_AW + 1)'(ARRAY_BITS),
      clk_i, rst_ni)
  `CM_ASSERT(a_read_in_session,
             rd_valid_o |-> read_bit < end_bit_q && read_bit + (BIT_AW + 1)'(WORD_W) > first_bit_q,
             clk_i, rst_ni)
  `CM_ASSERT(a_done_expected, rd_done_i |-> pending_q, clk_i, rst_ni)
  `CM_ASSERT(a_one_outstanding, pending_q |-> (!rd_valid_o || rd_done_i) && !next_valid_q, clk_i,
             rst_ni)
  `CM_ASSERT(a_read_again_taken, rd_again |-> rd_ready_i, clk_i, rst_ni)
  `CM_ASSERT(a_buffer_order, next_valid_q |-> word_valid_q, clk_i, rst_ni)
  `CM_ASSERT(a_idle_quiet, !busy_q |-> !rd_valid_o && !pending_q, clk_i, rst_ni)
  `CM_ASSERT(a_all_read, done_o && !format_err_o |-> fetch_q == '0, clk_i, rst_ni)
  `CM_ASSERT(a_read_count, rd_valid_o |-> fetch_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_crc_pass_fields, busy_q && !records_q |-> field_q inside {FLD_HEADER, FLD_REST},
             clk_i, rst_ni)
  `CM_ASSERT(a_record_pass_fields,
             busy_q && records_q |-> !(field_q inside {FLD_HEADER, FLD_REST}), clk_i, rst_ni)
  `CM_ASSERT(a_record_present, rec_valid_o |-> FUSE_TABLE[rec_mem_o].present && records_q, clk_i,
             rst_ni)
  `CM_ASSERT(a_record_canonical, rec_valid_o |-> rec_value_o == canonical(rec_value_o,
                                                                          FUSE_TABLE[rec_mem_o]),
             clk_i, rst_ni)
  `CM_ASSERT(a_record_before_done, rec_valid_o |-> busy_q && !done_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_bit_known, take && in_bit, clk_i, rst_ni)
  `CM_COVER(c_wait_data, busy_q && !stop_q && left_q != '0 && !word_valid_q, clk_i, rst_ni)
  `CM_COVER(c_both_words, next_valid_q, clk_i, rst_ni)
  `CM_COVER(c_read_again, rd_again, clk_i, rst_ni)
  `CM_COVER(c_read_again_word_used, rd_again && word_used, clk_i, rst_ni)
  `CM_COVER(c_drain_read, stop_q && pending_q, clk_i, rst_ni)
  `CM_COVER(c_absent, finish && fail && field_q == FLD_MASK, clk_i, rst_ni)
  `CM_COVER(c_into_crc, finish && fail && field_q != FLD_MASK, clk_i, rst_ni)
  `CM_COVER(c_crc_fail, done_o && !records_q && !crc_ok_o, clk_i, rst_ni)
  `CM_COVER(c_empty_mask, field_end && field_q == FLD_MASK && next_field == FLD_ID, clk_i, rst_ni)
`endif

endmodule
