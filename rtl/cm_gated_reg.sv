// =============================================================================
// cm_gated_reg.sv : register loaded through a clock gate
// =============================================================================

`include "cm_assert.svh"

module cm_gated_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic             gated_clk;
  logic [WIDTH-1:0] value_q;

  cm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_hold, !en_i |=> $stable(q_o), clk_i, rst_ni)

endmodule
