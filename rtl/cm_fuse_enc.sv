// =============================================================================
// cm_fuse_enc.sv : session encoder, length pass and bit pass
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_enc
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter cm_fuse_table_t FUSE_TABLE = cm_fuse_chip_pkg::CHIP_FUSE_TABLE
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic test_en_i,

    input logic [NUM_MEMS-1:0] dirty_i,

    // Length pass
    input  logic                len_start_i,
    output logic                len_done_o,
    output logic [        11:0] len_o,
    output logic [         5:0] records_o,
    output logic [NUM_MEMS-1:0] session_o,

    // Image reads, value valid in the grant cycle
    output logic                      img_req_o,
    output logic       [MEM_ID_W-1:0] img_mem_o,
    input  logic                      img_gnt_i,
    input  cm_repair_t                img_value_i,

    // Bit pass: session bits 16 to L-1, records then CRC
    input  logic bits_start_i,
    output logic bit_valid_o,
    input  logic bit_ready_i,
    output logic bit_o,
    output logic bit_last_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SESSION_LEN_W = 12;
  localparam int unsigned RECORDS_W = 6;
  localparam int unsigned FIELD_BIT_W = 4;
  localparam int unsigned WIDTH_W = FIELD_BIT_W + 1;
  localparam int unsigned ID_BIT_W = $clog2(MEM_ID_W);
  localparam int unsigned MASK_BIT_W = $clog2(REC_MASK_W);
  localparam int unsigned IO_BIT_W = $clog2(REPAIR_IO_W);

  `CM_STATIC_ASSERT(s_field_bits, (1 << FIELD_BIT_W) >= CRC_W && (1 << FIELD_BIT_W) >= REPAIR_ROW_W)
  `CM_STATIC_ASSERT(s_length_bits, SESSION_LEN_W > LEN_W)
  `CM_STATIC_ASSERT(
      s_length_max,
      NUM_MEMS * (REC_HEAD_W + 2 * (REPAIR_ROW_W + REPAIR_IO_W)) + MIN_DATA_LEN <= MAX_LEN)

  // The length pass walks the records one field per cycle and then runs the
  // header's marker and length through the CRC, so the bit pass starts with
  // the header already in the CRC register and streams one bit per cycle.
  typedef enum logic [3:0] {
    FLD_SEEK,
    FLD_ID,
    FLD_MASK,
    FLD_ROW0,
    FLD_ROW1,
    FLD_IO0,
    FLD_IO1,
    FLD_MARKER,
    FLD_LENGTH,
    FLD_CRC
  } field_e;

  // ===========================================================================
  // State
  // ===========================================================================
  logic                           busy_q;
  logic                           busy_d;
  logic                           bits_q;
  logic                           bits_d;
  field_e                         field_q;
  field_e                         field_d;
  logic         [FIELD_BIT_W-1:0] bit_q;
  logic         [FIELD_BIT_W-1:0] bit_d;
  logic                           loaded_q;
  logic                           loaded_d;
  logic                           len_done_q;
  logic                           len_done_d;

  // Registers behind clock gates
  logic         [   MEM_ID_W-1:0] id_q;
  cm_repair_t                     value_q;
  logic         [   NUM_MEMS-1:0] session_q;
  logic         [      LEN_W-1:0] len_q;
  logic         [      LEN_W-1:0] len_d;
  logic         [  RECORDS_W-1:0] records_q;
  logic         [  RECORDS_W-1:0] records_d;
  logic         [      CRC_W-1:0] crc_q;
  logic         [      CRC_W-1:0] crc_d;

  // ===========================================================================
  // Record fields
  // ===========================================================================
  cm_fuse_cfg_t                   cfg;
  logic         [ REC_MASK_W-1:0] use_mask;
  logic                           record_field;
  logic         [    WIDTH_W-1:0] field_width;
  logic                           field_bit;

  assign cfg          = FUSE_TABLE[id_q];
  assign use_mask     = {value_q.io_en, value_q.row_en};
  assign record_field = field_q inside {FLD_ID, FLD_MASK, FLD_ROW0, FLD_ROW1, FLD_IO0, FLD_IO1};

  always_comb begin
    field_width = WIDTH_W'(CRC_W);
    unique case (field_q)
      FLD_ID:             field_width = WIDTH_W'(MEM_ID_W);
      FLD_MASK:           field_width = WIDTH_W'(REC_MASK_W);
      FLD_ROW0, FLD_ROW1: field_width = WIDTH_W'(cfg.row_bits);
      FLD_IO0, FLD_IO1:   field_width = WIDTH_W'(cfg.io_bits);
      FLD_MARKER:         field_width = WIDTH_W'(MARKER_W);
      FLD_LENGTH:         field_width = WIDTH_W'(LEN_W);
      FLD_SEEK, FLD_CRC:  field_width = WIDTH_W'(CRC_W);
    endcase
  end

  always_comb begin
    field_bit = 1'b0;
    unique case (field_q)
      FLD_ID:     field_bit = id_q[bit_q[ID_BIT_W-1:0]];
      FLD_MASK:   field_bit = use_mask[bit_q[MASK_BIT_W-1:0]];
      FLD_ROW0:   field_bit = value_q.row[0][bit_q];
      FLD_ROW1:   field_bit = value_q.row[1][bit_q];
      FLD_IO0:    field_bit = value_q.io_pos[0][bit_q[IO_BIT_W-1:0]];
      FLD_IO1:    field_bit = value_q.io_pos[1][bit_q[IO_BIT_W-1:0]];
      FLD_MARKER: field_bit = 1'b1;
      FLD_LENGTH: field_bit = len_q[bit_q];
      FLD_SEEK:   field_bit = 1'b0;
      FLD_CRC:    field_bit = crc_q[CRC_W-1];
    endcase
  end

  // Optional fields after the current one, in record order
  logic   [REC_MASK_W-1:0] later_fields;
  field_e                  next_field;

  always_comb begin
    later_fields = '0;
    unique case (field_q)
      FLD_MASK: later_fields = 4'b1111;
      FLD_ROW0: later_fields = 4'b1110;
      FLD_ROW1: later_fields = 4'b1100;
      FLD_IO0: later_fields = 4'b1000;
      FLD_SEEK, FLD_ID, FLD_IO1, FLD_MARKER, FLD_LENGTH, FLD_CRC: later_fields = 4'b0000;
    endcase
    later_fields = later_fields & use_mask;

    if (later_fields[USE_ROW0]) begin
      next_field = FLD_ROW0;
    end else if (later_fields[USE_ROW1]) begin
      next_field = FLD_ROW1;
    end else if (later_fields[USE_IO0]) begin
      next_field = FLD_IO0;
    end else begin
      next_field = FLD_IO1;
    end
  end

  // Next dirty entry of the session
  logic [NUM_MEMS-1:0] later_ids;
  logic                next_found;
  logic [MEM_ID_W-1:0] next_id;

  always_comb begin
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      later_ids[i] = session_q[i] && (field_q == FLD_SEEK || MEM_ID_W'(i) > id_q);
    end
    next_found = |later_ids;
    next_id    = '0;
    for (int unsigned i = NUM_MEMS; i > 0; i--) begin
      if (later_ids[i-1]) begin
        next_id = MEM_ID_W'(i - 1);
      end
    end
  end

  // ===========================================================================
  // Field sequencer
  // ===========================================================================
  logic               step;
  logic [WIDTH_W-1:0] next_bit;
  logic               field_end;
  logic               record_end;
  logic               enter_record;
  logic               next_record;
  logic               crc_step;
  logic               len_step;
  logic               crc_in;
  logic               image_take;

  assign img_req_o = busy_q && (field_q == FLD_ID || field_q == FLD_MASK) && !loaded_q;
  // The image's read port takes this ID whenever no other unit reads, so it
  // rests at zero while the encoder is idle.
  assign img_mem_o = busy_q ? id_q : '0;
  assign image_take = img_req_o && img_gnt_i;

  assign bit_valid_o = busy_q && bits_q && (record_field || field_q == FLD_CRC)
                    && (field_q != FLD_MASK || loaded_q);
  assign bit_o = field_bit;
  assign bit_last_o = field_q == FLD_CRC && bit_q == FIELD_BIT_W'(CRC_W - 1);

  always_comb begin
    if (!busy_q || field_q == FLD_SEEK) begin
      step = 1'b0;
    end else if (bits_q) begin
      step = bit_valid_o && bit_ready_i;
    end else begin
      step = field_q != FLD_MASK || loaded_q;
    end
  end

  // The length pass takes a whole record field per cycle
  assign next_bit = WIDTH_W'(bit_q) + WIDTH_W'(1'b1);
  assign field_end = step && ((!bits_q && record_field) || next_bit == field_width);
  assign record_end   = field_end && field_q inside {FLD_MASK, FLD_ROW0, FLD_ROW1, FLD_IO0, FLD_IO1}
                     && later_fields == '0;
  assign enter_record = (busy_q && field_q == FLD_SEEK) || record_end;
  assign next_record = enter_record && next_found;
  assign crc_step = step && (bits_q || field_q inside {FLD_MARKER, FLD_LENGTH});
  assign len_step = field_end && !bits_q && record_field;
  assign crc_in = field_q == FLD_CRC ? crc_q[CRC_W-1] : field_bit;

  always_comb begin
    busy_d     = busy_q;
    bits_d     = bits_q;
    field_d    = field_q;
    bit_d      = bit_q;
    loaded_d   = loaded_q || image_take;
    len_done_d = 1'b0;

    // Bit of the current field
    if (step) begin
      bit_d = next_bit[FIELD_BIT_W-1:0];
    end

    // Next field
    if (field_end) begin
      bit_d = '0;
      unique case (field_q)
        FLD_ID:                                                   field_d = FLD_MASK;
        FLD_MARKER:                                               field_d = FLD_LENGTH;
        FLD_LENGTH: begin
          field_d    = FLD_SEEK;
          busy_d     = 1'b0;
          len_done_d = 1'b1;
        end
        FLD_CRC: begin
          field_d = FLD_SEEK;
          busy_d  = 1'b0;
        end
        FLD_SEEK, FLD_MASK, FLD_ROW0, FLD_ROW1, FLD_IO0, FLD_IO1: field_d = next_field;
      endcase
    end

    // Next record
    if (enter_record) begin
      bit_d = '0;
      if (next_found) begin
        field_d  = FLD_ID;
        loaded_d = 1'b0;
      end else begin
        field_d = bits_q ? FLD_CRC : FLD_MARKER;
      end
    end

    // Pass start
    if (len_start_i) begin
      busy_d  = 1'b1;
      bits_d  = 1'b0;
      field_d = FLD_SEEK;
      bit_d   = '0;
    end else if (bits_start_i) begin
      busy_d  = 1'b1;
      bits_d  = 1'b1;
      field_d = FLD_SEEK;
      bit_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      bits_q     <= 1'b0;
      field_q    <= FLD_SEEK;
      bit_q      <= '0;
      loaded_q   <= 1'b0;
      len_done_q <= 1'b0;
    end else begin
      busy_q     <= busy_d;
      bits_q     <= bits_d;
      field_q    <= field_d;
      bit_q      <= bit_d;
      loaded_q   <= loaded_d;
      len_done_q <= len_done_d;
    end
  end

  // ===========================================================================
  // Gated registers
  // ===========================================================================
  // The pass start shares each gate with the register's own update, and the
  // start never meets an update since both passes start idle.
  logic value_clk;
  logic session_clk;
  logic crc_clk;
  logic len_clk;
  logic record_clk;

  cm_clk_gate u_value_clk_gate (
      .clk_i    (clk_i),
      .en_i     (image_take),
      .test_en_i(test_en_i),
      .clk_o    (value_clk)
  );

  cm_clk_gate u_session_clk_gate (
      .clk_i    (clk_i),
      .en_i     (len_start_i),
      .test_en_i(test_en_i),
      .clk_o    (session_clk)
  );

  cm_clk_gate u_crc_clk_gate (
      .clk_i    (clk_i),
      .en_i     (crc_step || len_start_i),
      .test_en_i(test_en_i),
      .clk_o    (crc_clk)
  );

  cm_clk_gate u_len_clk_gate (
      .clk_i    (clk_i),
      .en_i     (len_step || len_start_i),
      .test_en_i(test_en_i),
      .clk_o    (len_clk)
  );

  cm_clk_gate u_record_clk_gate (
      .clk_i    (clk_i),
      .en_i     (next_record || len_start_i),
      .test_en_i(test_en_i),
      .clk_o    (record_clk)
  );

  // Entry value, taken in the grant cycle
  always_ff @(posedge value_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else begin
      value_q <= img_value_i;
    end
  end

  always_ff @(posedge session_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
    end else begin
      session_q <= dirty_i;
    end
  end

  // CRC, the header runs through it in the length pass
  always_comb begin
    if (len_start_i) begin
      crc_d = CRC_INIT;
    end else begin
      crc_d = {crc_q[CRC_W-2:0], 1'b0} ^ ((crc_in ^ crc_q[CRC_W-1]) ? CRC_POLY : '0);
    end
  end

  always_ff @(posedge crc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else begin
      crc_q <= crc_d;
    end
  end

  // Session length, a whole record field per step
  always_comb begin
    if (len_start_i) begin
      len_d = (|dirty_i) ? LEN_W'(MIN_DATA_LEN) : '0;
    end else begin
      len_d = len_q + LEN_W'(field_width);
    end
  end

  always_ff @(posedge len_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
    end else begin
      len_q <= len_d;
    end
  end

  // Record ID and count, the ID taken at a pass start is never read
  assign records_d = len_start_i ? '0 : records_q + RECORDS_W'(!bits_q);

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q      <= '0;
      records_q <= '0;
    end else begin
      id_q      <= next_id;
      records_q <= records_d;
    end
  end

  assign len_done_o = len_done_q;
  assign len_o      = SESSION_LEN_W'(len_q);
  assign records_o  = records_q;
  assign session_o  = session_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Pass order and bits sent, for checks only
  logic                     armed_q;
  logic [SESSION_LEN_W-1:0] sent_q;
  logic [     NUM_MEMS-1:0] present_mask;
  logic                     bit_take;

  assign bit_take = bit_valid_o && bit_ready_i;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_present
    assign present_mask[m] = FUSE_TABLE[m].present;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      sent_q  <= '0;
    end else begin
      if (len_done_q) begin
        armed_q <= 1'b1;
      end else if (len_start_i || bits_start_i) begin
        armed_q <= 1'b0;
      end
      if (bits_start_i) begin
        sent_q <= '0;
      end else if (bit_take) begin
        sent_q <= sent_q + SESSION_LEN_W'(1'b1);
      end
    end
  end

  `CM_ASSERT_HANDSHAKE(a_bit, bit_valid_o, bit_ready_i, {bit_o, bit_last_o}, clk_i, rst_ni)
  `CM_ASSERT_HANDSHAKE(a_img, img_req_o, img_gnt_i, img_mem_o, clk_i, rst_ni)
  `CM_ASSERT(a_len_start_idle, len_start_i |-> !busy_q && !bits_start_i, clk_i, rst_ni)
  `CM_ASSERT(a_bits_after_length, bits_start_i |-> !busy_q && armed_q && len_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_dirty_present, len_start_i |-> (dirty_i & ~present_mask) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_value_canonical, image_take |-> img_value_i == canonical(img_value_i, cfg), clk_i,
             rst_ni)
  `CM_ASSERT(a_record_in_session, busy_q && record_field |-> session_q[id_q], clk_i, rst_ni)
  `CM_ASSERT(a_field_widths, busy_q && record_field |-> cfg.row_bits != '0 && cfg.io_bits != '0,
             clk_i, rst_ni)
  // The length register holds MAX_LEN at most, so an overlong session shows as a wrap
  `CM_ASSERT(a_length_no_wrap, len_step |-> len_d > len_q, clk_i, rst_ni)
  `CM_ASSERT(a_session_length,
             bit_take && bit_last_o |-> sent_q + SESSION_LEN_W'(HEADER_W + 1) == len_o, clk_i,
             rst_ni)
  `CM_ASSERT(a_crc_closes, bit_take && bit_last_o |=> crc_q == '0, clk_i, rst_ni)
  `CM_ASSERT(a_header_pass, busy_q && field_q inside {FLD_MARKER, FLD_LENGTH} |-> !bits_q, clk_i,
             rst_ni)
  `CM_ASSERT(a_crc_field_pass, busy_q && field_q == FLD_CRC |-> bits_q, clk_i, rst_ni)
  `CM_ASSERT(a_no_bits_idle, !busy_q |-> !bit_valid_o && !img_req_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_bit_valid_known, bit_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_bit_known, bit_valid_o && bit_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_img_req_known, img_req_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_len_done_known, len_done_o, clk_i, rst_ni)
  `CM_COVER(c_grant_late, busy_q && field_q == FLD_MASK && !loaded_q, clk_i, rst_ni)
  `CM_COVER(c_bit_stall, bit_valid_o && !bit_ready_i, clk_i, rst_ni)
  `CM_COVER(c_empty_mask, record_end && field_q == FLD_MASK, clk_i, rst_ni)
  `CM_COVER(c_every_entry, len_done_o && records_o == RECORDS_W'(NUM_MEMS), clk_i, rst_ni)
  `CM_COVER(c_nothing_dirty, len_done_o && len_o == '0, clk_i, rst_ni)
`endif

endmodule
