// =============================================================================
// cm_clk_gate.sv : latch-based clock gate, behavioural model
// =============================================================================

`include "cm_assert.svh"

module cm_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // Enable latch, transparent while the clock is low
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT_KNOWN(a_enable_known, en_i || test_en_i, clk_i, 1'b1)

endmodule
