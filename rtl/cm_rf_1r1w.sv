// =============================================================================
// cm_rf_1r1w.sv : latch-based register file, one write port
// =============================================================================

`include "cm_assert.svh"

module cm_rf_1r1w #(
    parameter  int unsigned DEPTH = 16,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             test_en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic [WIDTH-1:0] wdata_q_o
);

  // ===========================================================================
  // Write data register
  // ===========================================================================
  logic             wdata_clk;
  logic [WIDTH-1:0] wdata_q;

  cm_clk_gate u_wdata_clk_gate (
      .clk_i    (clk_i),
      .en_i     (we_i),
      .test_en_i(test_en_i),
      .clk_o    (wdata_clk)
  );

  always_ff @(posedge wdata_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q <= '0;
    end else begin
      wdata_q <= wdata_i;
    end
  end

  assign wdata_q_o = wdata_q;

  // ===========================================================================
  // Entries
  // ===========================================================================
  // The gate of an entry opens in the high phase of the cycle after the write
  // and its latches take the write data register. Latches have no reset, and
  // the reader keeps its own valid bits.
  logic [DEPTH-1:0] entry_we;
  logic [DEPTH-1:0] entry_clk;
  logic [WIDTH-1:0] entry_data[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    assign entry_we[i] = we_i && (waddr_i == AW'(unsigned'(i)));

    cm_clk_gate u_clk_gate (
        .clk_i    (clk_i),
        .en_i     (entry_we[i]),
        .test_en_i(test_en_i),
        .clk_o    (entry_clk[i])
    );

    logic [WIDTH-1:0] data_q;

    always_latch begin
      if (entry_clk[i]) begin
        data_q = wdata_q;
      end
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
  // A read of the entry written in the same cycle is not supported. The
  // latches open only after the clock edge at which the reader samples, and
  // simulators disagree on which data that reader sees.
  `CM_ASSERT(a_read_during_write, !(we_i && re_i && (raddr_i == waddr_i)), clk_i, rst_ni)
  `CM_ASSERT(a_waddr_range, !we_i || (32'(waddr_i) < DEPTH), clk_i, rst_ni)
  `CM_ASSERT(a_raddr_range, !re_i || (32'(raddr_i) < DEPTH), clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_we_known, we_i, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_re_known, re_i, clk_i, rst_ni)

endmodule
