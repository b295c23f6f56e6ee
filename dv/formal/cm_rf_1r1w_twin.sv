// =============================================================================
// cm_rf_1r1w_twin.sv : flop-based register file for the formal proofs
// =============================================================================

// Stands in for the latch-based register file in the CAM proofs, which take
// flops only. The equivalence proof of cm_rf.sby shows that both agree at
// the ports.
module cm_rf_1r1w #(
    parameter  int unsigned DEPTH = 16,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic             re_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic [WIDTH-1:0] wdata_q_o
);

  // ===========================================================================
  // Write data register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q_o <= '0;
    end else if (we_i || test_en_i) begin
      wdata_q_o <= wdata_i;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic [WIDTH-1:0] entry_data[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [WIDTH-1:0] data_q;

    always_ff @(posedge clk_i) begin
      if ((we_i && (waddr_i == AW'(unsigned'(i)))) || test_en_i) begin
        data_q <= wdata_i;
      end
    end

    assign entry_data[i] = data_q;
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  assign rdata_o = entry_data[raddr_i];

endmodule
