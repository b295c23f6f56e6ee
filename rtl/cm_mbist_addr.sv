// =============================================================================
// cm_mbist_addr.sv : March counter and address permutation
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_addr
  import cm_mbist_pkg::*;
(
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Width, latency and stages of the entry belong to the bus and comparator
    input  cm_mem_cfg_t              mem_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cm_seq_op_t               op_i,
    output logic                     last_o,
    output cm_op_tag_t               tag_o,
    output logic        [ADDR_W-1:0] addr_o
);

  localparam int unsigned FIELD_W = 4;
  localparam int unsigned SPARE_B_ROW_BITS = 2;

  // ===========================================================================
  // Element range
  // ===========================================================================
  logic               op_valid;
  logic               spare_b;
  logic [FIELD_W-1:0] col_bits;
  logic [FIELD_W-1:0] mem_row_bits;
  logic [FIELD_W-1:0] row_bits;
  logic [FIELD_W-1:0] index_bits;
  logic [ ADDR_W-1:0] index_last;
  logic [ ADDR_W-1:0] index_start;
  logic [ ADDR_W-1:0] index;
  logic [ ADDR_W-1:0] count_d;
  logic [ ADDR_W-1:0] count_q;

  assign op_valid     = op_i.kind != OP_NONE;
  assign spare_b      = op_i.run == RUN_SPARE_B;
  assign col_bits     = FIELD_W'(mem_cfg_i.col_bits);

  // Spare pass B covers logical rows 0 to 3 only
  assign mem_row_bits = mem_cfg_i.addr_bits - col_bits;
  assign row_bits     = spare_b ? FIELD_W'(SPARE_B_ROW_BITS) : mem_row_bits;
  assign index_bits   = row_bits + col_bits;
  assign index_last   = ~({ADDR_W{1'b1}} << index_bits);
  assign index_start  = (op_i.order == ORDER_DOWN) ? index_last : '0;
  assign index        = op_i.first ? index_start : count_q;

  assign last_o       = (op_i.order == ORDER_DOWN) ? (index == '0) : (index == index_last);

  // ===========================================================================
  // March counter
  // ===========================================================================
  always_comb begin
    count_d = count_q;
    if (op_valid && op_i.adv) begin
      count_d = (op_i.order == ORDER_DOWN) ? index - ADDR_W'(1'b1) : index + ADDR_W'(1'b1);
    end else if (op_valid && op_i.first) begin
      count_d = index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Logical address
  // ===========================================================================
  logic [ ROW_W-1:0] row_field;
  logic [ COL_W-1:0] col_mask;
  logic [ ROW_W-1:0] row;
  logic [ COL_W-1:0] col;
  logic [ADDR_W-1:0] addr;

  assign row_field = ~({ROW_W{1'b1}} << row_bits);
  assign col_mask  = ~({COL_W{1'b1}} << mem_cfg_i.col_bits);

  always_comb begin
    if (op_i.step == STEP_FAST_ROW) begin
      row  = index & row_field;
      col  = COL_W'(index >> row_bits) & col_mask;
      addr = (row << mem_cfg_i.col_bits) | ADDR_W'(col);
    end else begin
      row  = index >> mem_cfg_i.col_bits;
      col  = index[COL_W-1:0] & col_mask;
      addr = index;
    end
  end

  // ===========================================================================
  // Physical row and column
  // ===========================================================================
  logic [ROW_W-1:0] row_swapped;
  logic [ROW_W-1:0] prow;
  logic [COL_W-1:0] pcol;

  assign row_swapped = mem_cfg_i.row_swap ? {row[ROW_W-1:2], row[0], row[1]} : row;
  assign prow        = row_swapped ^ mem_cfg_i.row_xor;
  assign pcol        = col ^ mem_cfg_i.col_xor;

  // ===========================================================================
  // Spare row placement
  // ===========================================================================
  logic spare_row;

  always_comb begin
    unique case (op_i.run)
      RUN_SPARE_A: spare_row = row[ROW_W-1:1] == '0;
      RUN_SPARE_B: spare_row = (row[ROW_W-1:2] == '0) && row[1];
      RUN_MAIN, RUN_VERIFY: spare_row = 1'b0;
    endcase
  end

  // ===========================================================================
  // Tag and address register
  // ===========================================================================
  cm_op_tag_t              tag_d;
  cm_op_tag_t              tag_q;
  logic       [ADDR_W-1:0] addr_q;
  logic                    elem_end;

  assign elem_end = op_i.adv && last_o;

  always_comb begin
    tag_d = '0;
    if (op_valid) begin
      tag_d.kind      = op_i.kind;
      tag_d.pol       = op_i.pol;
      tag_d.bkg       = op_i.bkg;
      tag_d.run       = op_i.run;
      tag_d.elem      = op_i.elem;
      tag_d.rpos      = op_i.rpos;
      tag_d.rlast     = op_i.rlast;
      tag_d.elem_end  = elem_end;
      tag_d.pass_end  = elem_end && op_i.last_elem;
      tag_d.spare_row = spare_row;
      tag_d.spare_idx = spare_row && row[0];
      tag_d.prow      = prow;
      tag_d.pcol      = pcol;
    end
  end

  // The address holds through idle cycles to keep the bus quiet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      addr_q <= '0;
    end else begin
      tag_q <= tag_d;
      if (op_valid) begin
        addr_q <= addr;
      end
    end
  end

  assign tag_o  = tag_q;
  assign addr_o = addr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Element tracking for the sequencer's op protocol
  logic elem_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_open_q <= 1'b0;
    end else if (op_valid) begin
      elem_open_q <= !elem_end;
    end
  end

  `CM_ASSERT(a_first_opens_elem, op_valid && !elem_open_q |-> op_i.first, clk_i, rst_ni)
`endif

  `CM_ASSERT(a_index_range, op_valid |-> (index & ~index_last) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_addr_range, op_valid |-> (addr >> mem_cfg_i.addr_bits) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_spare_b_rows, op_valid && spare_b |-> row[ROW_W-1:2] == '0, clk_i, rst_ni)
  `CM_ASSERT(a_spare_row_in_spare_runs,
             tag_o.spare_row |-> (tag_o.run == RUN_SPARE_A) || (tag_o.run == RUN_SPARE_B), clk_i,
             rst_ni)
  `CM_ASSERT(a_row_xor_fits, op_valid |-> (mem_cfg_i.row_xor >> mem_row_bits) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_col_xor_fits, op_valid |-> (mem_cfg_i.col_xor & ~col_mask) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_prow_range, op_valid |-> (prow >> mem_row_bits) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_col_bits_range, op_valid |-> col_bits < mem_cfg_i.addr_bits, clk_i, rst_ni)
  `CM_ASSERT(a_pass_end_marks_elem, tag_o.pass_end |-> tag_o.elem_end, clk_i, rst_ni)
  `CM_ASSERT(a_idle_unmarked, tag_o.kind == OP_NONE |-> !tag_o.elem_end && !tag_o.spare_row, clk_i,
             rst_ni)
  `CM_ASSERT(a_spare_idx_on_row, tag_o.spare_idx |-> tag_o.spare_row, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_last_known, op_valid ? last_o : 1'b0, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_kind_known, tag_o.kind, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_addr_known, addr_o, clk_i, rst_ni)

  `CM_COVER(c_down_elem_end, op_valid && elem_end && op_i.order == ORDER_DOWN, clk_i, rst_ni)
  `CM_COVER(c_fast_row_spare_b, op_valid && spare_b && op_i.step == STEP_FAST_ROW && elem_end,
            clk_i, rst_ni)
  `CM_COVER(c_pass_end, tag_o.pass_end, clk_i, rst_ni)

endmodule
