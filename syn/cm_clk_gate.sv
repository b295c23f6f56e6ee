// =============================================================================
// cm_clk_gate.sv : clock gate on the library's integrated cell
// =============================================================================

`include "cm_assert.svh"

// Replaces rtl/cm_clk_gate.sv in synthesis only. The latch and AND of the
// behavioural model would be mapped to a loose latch and gate, so the
// integrated clock gate of the standard-cell library is used instead.
module cm_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  sg13g2_lgcp_1 u_icg (
      .CLK (clk_i),
      .GATE(en_i || test_en_i),
      .GCLK(clk_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT_KNOWN(a_enable_known, en_i || test_en_i, clk_i, 1'b1)

endmodule
