// =============================================================================
// cm_mbist_hsc.sv : Hamming syndrome compressor, one symbol per cycle
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_hsc
  import cm_mbist_pkg::*;
#(
    parameter int unsigned CODE_W        = SYM_W + 2,
    parameter int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1)
) (
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     clear_i,
    input  logic [      WIDTH_W-1:0] width_i,
    input  logic                     syn_valid_i,
    output logic                     syn_ready_o,
    input  logic [       DATA_W-1:0] syn_i,
    output logic                     code_valid_o,
    input  logic                     code_ready_i,
    output logic [       CODE_W-1:0] code_o,
    output logic [CODE_LENGTH_W-1:0] code_length_o
);

  // ===========================================================================
  // Sizes and codes
  // ===========================================================================
  localparam int unsigned NUM_SYMBOLS = DATA_W / SYM_W;
  localparam int unsigned SYMBOL_INDEX_W = $clog2(NUM_SYMBOLS);
  localparam int unsigned POS_W = $clog2(SYM_W);

  localparam logic [CODE_LENGTH_W-1:0] LENGTH_ZERO = CODE_LENGTH_W'(1);
  localparam logic [CODE_LENGTH_W-1:0] LENGTH_ONE_HOT = CODE_LENGTH_W'(2 + POS_W);
  localparam logic [CODE_LENGTH_W-1:0] LENGTH_RAW = CODE_LENGTH_W'(2 + SYM_W);

  localparam logic [1:0] PREFIX_ONE_HOT = 2'b01;
  localparam logic [1:0] PREFIX_RAW = 2'b11;

  `CM_STATIC_ASSERT(s_code_width, CODE_W == SYM_W + 2)
  `CM_STATIC_ASSERT(s_symbol_width, SYM_W == 8)
  `CM_STATIC_ASSERT(s_whole_symbols, NUM_SYMBOLS * SYM_W == DATA_W)

  // ===========================================================================
  // Symbol counter
  // ===========================================================================
  logic [SYMBOL_INDEX_W-1:0] index_q;
  logic [SYMBOL_INDEX_W-1:0] index_d;
  logic [SYMBOL_INDEX_W-1:0] last_index;
  logic                      last;
  logic                      take;

  assign last_index = SYMBOL_INDEX_W'((width_i - WIDTH_W'(1'b1)) >> $clog2(SYM_W));
  assign last       = index_q == last_index;
  assign take       = syn_valid_i && code_ready_i;

  always_comb begin
    index_d = index_q;
    if (take) begin
      index_d = last ? '0 : index_q + SYMBOL_INDEX_W'(1'b1);
    end
    if (clear_i) begin
      index_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else begin
      index_q <= index_d;
    end
  end

  assign code_valid_o = syn_valid_i;
  assign syn_ready_o  = take && last;

  // ===========================================================================
  // Symbol select
  // ===========================================================================
  // The syndrome is already masked to the width upstream. Clear the bits at and
  // above W again anyway, because the code of the last symbol depends on them.
  logic [SYM_W-1:0] symbol_raw;
  logic [SYM_W-1:0] tail_mask;
  logic [SYM_W-1:0] symbol;
  logic [POS_W-1:0] tail_bits;

  assign symbol_raw = syn_i[index_q*SYM_W+:SYM_W];
  assign tail_bits  = width_i[POS_W-1:0];

  always_comb begin
    tail_mask = '1;
    if (last && tail_bits != '0) begin
      tail_mask = ~(SYM_W'('1) << tail_bits);
    end
  end

  assign symbol = symbol_raw & tail_mask;

  // ===========================================================================
  // Symbol code
  // ===========================================================================
  logic [POS_W-1:0] position;
  logic             zero;
  logic             one_hot;

  assign position[0] = |(symbol & 8'hAA);
  assign position[1] = |(symbol & 8'hCC);
  assign position[2] = |(symbol & 8'hF0);
  assign zero        = symbol == '0;
  assign one_hot     = symbol == (SYM_W'(1'b1) << position);

  always_comb begin
    if (zero) begin
      code_o        = '0;
      code_length_o = LENGTH_ZERO;
    end else if (one_hot) begin
      code_o        = CODE_W'({position, PREFIX_ONE_HOT});
      code_length_o = LENGTH_ONE_HOT;
    end else begin
      code_o        = {symbol, PREFIX_RAW};
      code_length_o = LENGTH_RAW;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT_HANDSHAKE(a_syn, syn_valid_i, syn_ready_o || clear_i, {width_i, syn_i}, clk_i, rst_ni)
  `CM_ASSERT_HANDSHAKE(a_code, code_valid_o, code_ready_i || clear_i, {code_o, code_length_o},
                       clk_i, rst_ni)
  `CM_ASSERT(a_index_idle, syn_valid_i || index_q == '0, clk_i, rst_ni)
  `CM_ASSERT(a_index_bound, !syn_valid_i || index_q <= last_index, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_code_valid_known, code_valid_o, clk_i, rst_ni)
  `CM_COVER(c_zero, take && zero, clk_i, rst_ni)
  `CM_COVER(c_one_hot, take && one_hot && !zero, clk_i, rst_ni)
  `CM_COVER(c_raw, take && !one_hot && !zero, clk_i, rst_ni)

endmodule
