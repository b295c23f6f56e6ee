// =============================================================================
// cm_mbist_cmp.sv : Hamming syndrome and fail summary
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_cmp
  import cm_mbist_pkg::*;
(
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the width of the entry matters here
    input  cm_mem_cfg_t              mem_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cm_op_tag_t               tag_i,
    input  logic        [DATA_W-1:0] rdata_i,
    output cm_cmp_out_t              out_o,
    output cm_fsum_t                 fsum_o,
    output logic                     busy_o
);

  localparam int unsigned INDEX_W = $clog2(DATA_W);
  localparam int unsigned LOW_W = INDEX_W / 2;
  localparam int unsigned HIGH_W = INDEX_W - LOW_W;
  localparam int unsigned LOW_N = 1 << LOW_W;
  localparam int unsigned HIGH_N = 1 << HIGH_W;
  localparam int unsigned WIDTH_HIGH_W = WIDTH_W - LOW_W;
  localparam int unsigned SPARE_COLS = 2;

  // ===========================================================================
  // Stage 1: expected data
  // ===========================================================================
  // Returning data is registered only as its syndrome, so the stage 1
  // registers are the controller's return register. The read data comes
  // straight from the bus and meets one XOR and one AND before the flop.
  logic [DATA_W-1:0] expect_data;

  cm_mbist_bkg u_expect (
      .bkg_i (tag_i.bkg),
      .pol_i (tag_i.pol),
      .data_o(expect_data)
  );

  // ===========================================================================
  // Stage 1: syndrome
  // ===========================================================================
  // Width mask from nibble decodes of W, cleared for anything but a read
  logic                    in_read;
  logic [WIDTH_HIGH_W-1:0] width_high;
  logic [       LOW_W-1:0] width_low;
  logic [      HIGH_N-1:0] high_below;
  logic [      HIGH_N-1:0] high_equal;
  logic [       LOW_N-1:0] low_below;
  logic [      DATA_W-1:0] read_mask;
  logic [      DATA_W-1:0] syndrome_d;

  assign in_read                 = tag_i.kind == OP_READ;
  assign {width_high, width_low} = mem_cfg_i.width;

  for (genvar h = 0; h < HIGH_N; h++) begin : g_width_high
    localparam logic [WIDTH_HIGH_W-1:0] INDEX = WIDTH_HIGH_W'(h);
    assign high_below[h] = in_read && (INDEX < width_high);
    assign high_equal[h] = in_read && (INDEX == width_high);
  end

  // verilator lint_off CMPCONST
  // The last compare is against the largest nibble value and always false
  for (genvar l = 0; l < LOW_N; l++) begin : g_width_low
    localparam logic [LOW_W-1:0] INDEX = LOW_W'(l);
    assign low_below[l] = INDEX < width_low;
  end
  // verilator lint_on CMPCONST

  for (genvar i = 0; i < DATA_W; i++) begin : g_read_mask
    assign read_mask[i] = high_below[i/LOW_N] || (high_equal[i/LOW_N] && low_below[i%LOW_N]);
  end

  assign syndrome_d = (expect_data ^ rdata_i) & read_mask;

  // verilator lint_off UNUSEDSIGNAL
  // The polarity is spent on the expected data before this register
  cm_op_tag_t              tag_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [DATA_W-1:0] syndrome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q      <= '0;
      syndrome_q <= '0;
    end else begin
      tag_q      <= tag_i;
      syndrome_q <= syndrome_d;
    end
  end

  // ===========================================================================
  // Stage 2: fail flag
  // ===========================================================================
  logic stage_valid;
  logic stage_read;
  logic stage_fail;

  assign stage_valid = tag_q.kind != OP_NONE;
  assign stage_read  = tag_q.kind == OP_READ;
  assign stage_fail  = stage_read && (|syndrome_q);

  // Other rows of a spare pass report only IOs W-2 and W-1, which a two-bit
  // funnel shift picks beside the search tree.
  logic               spare_run;
  logic               spare_cols_only;
  logic [WIDTH_W-1:0] spare_io_first;
  logic [        1:0] spare_col_fail;

  assign spare_run       = (tag_q.run == RUN_SPARE_A) || (tag_q.run == RUN_SPARE_B);
  assign spare_cols_only = spare_run && !tag_q.spare_row;
  assign spare_io_first  = mem_cfg_i.width - WIDTH_W'(SPARE_COLS);
  assign spare_col_fail  = 2'(syndrome_q >> spare_io_first);

  // ===========================================================================
  // Stage 2: two lowest candidates
  // ===========================================================================
  // Balanced tree of nodes that carry at-least-one, two and three flags and
  // the two lowest indices of their half.
  typedef struct packed {
    logic               three;
    logic               two;
    logic               any;
    logic [INDEX_W-1:0] first;
    logic [INDEX_W-1:0] second;
  } pick_t;

  function automatic pick_t pick_merge(pick_t low, pick_t high, int unsigned level);
    pick_t               node;
    logic  [INDEX_W-1:0] high_first;
    logic  [INDEX_W-1:0] high_second;
    high_first  = high.first | (INDEX_W'(1'b1) << (level - 1));
    high_second = high.second | (INDEX_W'(1'b1) << (level - 1));
    node.any    = low.any || high.any;
    node.two    = low.two || high.two || (low.any && high.any);
    node.three  = low.three || high.three || (low.two && high.any) || (low.any && high.two);
    node.first  = low.any ? low.first : high_first;
    if (low.two) begin
      node.second = low.second;
    end else if (low.any) begin
      node.second = high_first;
    end else begin
      node.second = high_second;
    end
    return node;
  endfunction

  for (genvar level = 0; level <= INDEX_W; level++) begin : g_tree
    localparam int unsigned NODES = DATA_W >> level;
    pick_t node[NODES];
    for (genvar n = 0; n < NODES; n++) begin : g_node
      if (level == 0) begin : g_leaf
        assign node[n] = '{three: 1'b0, two: 1'b0, any: syndrome_q[n], first: '0, second: '0};
      end else begin : g_merge
        assign node[n] = pick_merge(g_tree[level-1].node[2*n], g_tree[level-1].node[2*n+1], level);
      end
    end
  end

  pick_t pick;

  assign pick = g_tree[INDEX_W].node[0];

  // ===========================================================================
  // Stage 2: positions
  // ===========================================================================
  // Spare pass A moves IOs W-2 and W-1 to columns W and W+1, spare pass B
  // moves every IO up by two columns.
  logic [PCOL_W-1:0] first_io;
  logic [PCOL_W-1:0] second_io;
  logic              first_shift;
  logic              second_shift;
  logic [PCOL_W-1:0] spare_col_first;
  logic [       1:0] count;
  logic [PCOL_W-1:0] pos0;
  logic [PCOL_W-1:0] pos1;

  assign first_io = PCOL_W'(pick.first);
  assign second_io = PCOL_W'(pick.second);

  assign first_shift     = (tag_q.run == RUN_SPARE_B) ||
                           ((tag_q.run == RUN_SPARE_A) && (first_io >= spare_io_first));
  assign second_shift    = (tag_q.run == RUN_SPARE_B) ||
                           ((tag_q.run == RUN_SPARE_A) && (second_io >= spare_io_first));
  assign spare_col_first = mem_cfg_i.width;

  always_comb begin
    count = 2'd0;
    pos0  = '0;
    pos1  = '0;
    if (spare_cols_only) begin
      count = 2'(spare_col_fail[0]) + 2'(spare_col_fail[1]);
      if (spare_col_fail[0]) begin
        pos0 = spare_col_first;
      end else if (spare_col_fail[1]) begin
        pos0 = spare_col_first + PCOL_W'(1'b1);
      end
      if (&spare_col_fail) begin
        pos1 = spare_col_first + PCOL_W'(1'b1);
      end
    end else begin
      if (pick.three) begin
        count = 2'd3;
      end else if (pick.two) begin
        count = 2'd2;
      end else if (pick.any) begin
        count = 2'd1;
      end
      if (pick.any) begin
        pos0 = first_shift ? first_io + PCOL_W'(SPARE_COLS) : first_io;
      end
      if (pick.two) begin
        pos1 = second_shift ? second_io + PCOL_W'(SPARE_COLS) : second_io;
      end
    end
  end

  // ===========================================================================
  // Stage 2: output registers
  // ===========================================================================
  cm_cmp_out_t out_d;
  cm_cmp_out_t out_q;
  cm_fsum_t    fsum_d;
  cm_fsum_t    fsum_q;

  always_comb begin
    out_d          = '0;
    out_d.syndrome = syndrome_q;
    if (stage_valid) begin
      out_d.valid    = 1'b1;
      out_d.read     = stage_read;
      out_d.fail     = stage_fail;
      out_d.elem_end = tag_q.elem_end;
      out_d.pass_end = tag_q.pass_end;
      out_d.run      = tag_q.run;
      out_d.pass     = tag_q.bkg;
      out_d.elem     = tag_q.elem;
      out_d.rpos     = tag_q.rpos;
      out_d.rlast    = tag_q.rlast;
      out_d.prow     = tag_q.prow;
      out_d.pcol     = tag_q.pcol;
    end
  end

  always_comb begin
    fsum_d = '0;
    if (stage_fail && (tag_q.run != RUN_VERIFY)) begin
      fsum_d.valid     = 1'b1;
      fsum_d.run       = tag_q.run;
      fsum_d.spare_row = tag_q.spare_row;
      fsum_d.spare_idx = tag_q.spare_idx;
      fsum_d.prow      = tag_q.prow;
      fsum_d.count     = count;
      fsum_d.pos0      = pos0;
      fsum_d.pos1      = pos1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      fsum_q <= '0;
    end else begin
      out_q  <= out_d;
      fsum_q <= fsum_d;
    end
  end

  assign out_o  = out_q;
  assign fsum_o = fsum_q;
  assign busy_o = stage_valid || out_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_STATIC_ASSERT(s_width_power_of_two, DATA_W == (1 << INDEX_W))
  `CM_STATIC_ASSERT(s_io_index_width, IO_W == INDEX_W)
  `CM_STATIC_ASSERT(s_column_width, PCOL_W > INDEX_W)

  // Search tree against a plain count
`ifndef SYNTHESIS
  logic [DATA_W-1:0] below_first;
  logic [DATA_W-1:0] below_second;
  logic [PCOL_W-1:0] top_col;
  logic              pos0_in_main;
  logic              pos1_in_main;
  logic              other_row;

  assign below_first  = syndrome_q & ~({DATA_W{1'b1}} << pick.first);
  assign below_second = syndrome_q & ~({DATA_W{1'b1}} << pick.second);
  assign top_col      = mem_cfg_i.width + PCOL_W'(1'b1);
  assign pos0_in_main = fsum_o.pos0 < mem_cfg_i.width;
  assign pos1_in_main = fsum_o.pos1 < mem_cfg_i.width;
  assign other_row    = fsum_o.valid && (fsum_o.run != RUN_MAIN) && !fsum_o.spare_row;
`endif

  `CM_ASSERT(a_pick_any, pick.any == (syndrome_q != '0), clk_i, rst_ni)
  `CM_ASSERT(a_pick_two, pick.two == ($countones(syndrome_q) >= 2), clk_i, rst_ni)
  `CM_ASSERT(a_pick_three, pick.three == ($countones(syndrome_q) >= 3), clk_i, rst_ni)
  `CM_ASSERT(a_pick_first, pick.any |-> syndrome_q[pick.first] && below_first == '0, clk_i, rst_ni)
  `CM_ASSERT(a_pick_second_set, pick.two |-> syndrome_q[pick.second], clk_i, rst_ni)
  `CM_ASSERT(a_pick_second_next, pick.two |-> $countones(below_second) == 1, clk_i, rst_ni)

  // Output entries
  `CM_ASSERT(a_syndrome_width, out_o.valid |-> (out_o.syndrome >> mem_cfg_i.width) == '0, clk_i,
             rst_ni)
  `CM_ASSERT(a_fail_is_syndrome, out_o.fail == (out_o.read && (out_o.syndrome != '0)), clk_i,
             rst_ni)
  `CM_ASSERT(a_write_clean, out_o.valid && !out_o.read |-> out_o.syndrome == '0, clk_i, rst_ni)
  `CM_ASSERT(a_idle_clean, !out_o.valid |-> !out_o.read && !out_o.elem_end, clk_i, rst_ni)
  `CM_ASSERT(a_idle_no_syndrome, !out_o.valid |-> out_o.syndrome == '0, clk_i, rst_ni)
  `CM_ASSERT(a_pass_end_marks_elem, out_o.pass_end |-> out_o.elem_end, clk_i, rst_ni)

  // Fail summary
  `CM_ASSERT(a_fsum_on_fail, fsum_o.valid |-> out_o.fail && (out_o.run != RUN_VERIFY), clk_i,
             rst_ni)
  `CM_ASSERT(a_fail_has_fsum, out_o.fail && (out_o.run != RUN_VERIFY) |-> fsum_o.valid, clk_i,
             rst_ni)
  `CM_ASSERT(a_fsum_row, fsum_o.valid |-> fsum_o.prow == out_o.prow, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_run, fsum_o.valid |-> fsum_o.run == out_o.run, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_order, fsum_o.count >= 2'd2 |-> fsum_o.pos0 < fsum_o.pos1, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_pos0_unused, fsum_o.count == 2'd0 |-> fsum_o.pos0 == '0, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_pos1_unused, fsum_o.count <= 2'd1 |-> fsum_o.pos1 == '0, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_main_io,
             fsum_o.valid && (fsum_o.run == RUN_MAIN) |-> pos0_in_main && pos1_in_main, clk_i,
             rst_ni)
  `CM_ASSERT(a_fsum_spare_count, other_row |-> fsum_o.count <= 2'd2, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_spare_cols, other_row && fsum_o.count != 2'd0 |-> !pos0_in_main, clk_i, rst_ni)
  `CM_ASSERT(a_fsum_column_range, fsum_o.pos0 <= top_col && fsum_o.pos1 <= top_col, clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_out_valid_known, out_o.valid, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_fsum_valid_known, fsum_o.valid, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  `CM_COVER(c_count_three, fsum_o.valid && fsum_o.count == 2'd3, clk_i, rst_ni)
  `CM_COVER(c_spare_a_crossing, (fsum_o.run == RUN_SPARE_A) && fsum_o.pos1 == top_col, clk_i,
            rst_ni)
  `CM_COVER(c_spare_b_columns, other_row && (fsum_o.run == RUN_SPARE_B) && fsum_o.count == 2'd2,
            clk_i, rst_ni)

endmodule
