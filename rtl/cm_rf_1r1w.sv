// =============================================================================
// cm_rf_1r1w.sv : register file of clock-gated flops, one write port
// =============================================================================

`include "cm_assert.svh"

module cm_rf_1r1w #(
    parameter  int unsigned DEPTH = 16,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Used by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Entries have no reset, and the reader keeps its own valid bits.
  logic [DEPTH-1:0] entry_we;
  logic [DEPTH-1:0] entry_clk;
  logic [WIDTH-1:0] entry_data[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    assign entry_we[i] = we_i && (waddr_i == AW'(unsigned'(i)));

    cm_clk_gate u_clk_gate (
        .clk_i    (clk_i),
        .en_i     (entry_we[i]),
        .test_en_i(1'b0),
        .clk_o    (entry_clk[i])
    );

    logic [WIDTH-1:0] data_q;

    always_ff @(posedge entry_clk[i]) begin
      data_q <= wdata_i;
    end

    assign entry_data[i] = data_q;
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  assign rdata_o = entry_data[raddr_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT_KNOWN(a_we_known, we_i, clk_i, rst_ni)
  `CM_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < DEPTH, clk_i, rst_ni)

endmodule
