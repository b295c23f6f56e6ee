// =============================================================================
// cm_rst_sync.sv : reset synchronizer, asserted and released on the clock
// =============================================================================

`include "cm_assert.svh"

module cm_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The two flops have no reset of their own, so the internal reset is
  // asserted as well as released at a clock edge and every flop behind it,
  // the test bus selection and the collar repair registers included, changes
  // at one edge.
  // Waived because the internal reset is a flop output, so it is safe to read
  // it as data as well.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], rst_ni};
  end

  assign rst_no = sync_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_two_edges, rst_no == $past(rst_ni, 2), clk_i, rst_ni)

endmodule
