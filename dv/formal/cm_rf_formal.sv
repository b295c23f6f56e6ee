// =============================================================================
// cm_rf_formal.sv : latch register file against its flop twin
// =============================================================================

// Read by read_verilog, which takes the global clock of the multiclock proof
module cm_rf_formal (
    input logic       rst_n_next,
    input logic       test_en_next,
    input logic       we_next,
    input logic [1:0] waddr_next,
    input logic [7:0] wdata_next,
    input logic       re_next,
    input logic [1:0] raddr_next
);

  localparam int DEPTH = 4;
  localparam int WIDTH = 8;

  // ===========================================================================
  // Clock and registered port drivers
  // ===========================================================================
  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  logic             test_en = 1'b0;
  logic             we = 1'b0;
  logic [      1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re = 1'b0;
  logic [      1:0] raddr;

  always @($global_clock) begin
    clk <= !clk;
  end

  always_ff @(posedge clk) begin
    rst_ni  <= rst_n_next;
    test_en <= test_en_next;
    we      <= we_next;
    waddr   <= waddr_next;
    wdata   <= wdata_next;
    re      <= re_next;
    raddr   <= raddr_next;
  end

  // No transfer in reset, and no read of the entry written in the same cycle
  always_comb begin
    assume (rst_n_next || (!we_next && !test_en_next));
    assume (!(we_next && re_next && (raddr_next == waddr_next)));
  end

  // ===========================================================================
  // Register files
  // ===========================================================================
  logic [WIDTH-1:0] latch_rdata;
  logic [WIDTH-1:0] latch_wdata_q;
  logic [WIDTH-1:0] twin_rdata;
  logic [WIDTH-1:0] twin_wdata_q;

  cm_rf_1r1w u_latch (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .test_en_i(test_en),
      .we_i     (we),
      .waddr_i  (waddr),
      .wdata_i  (wdata),
      .re_i     (re),
      .raddr_i  (raddr),
      .rdata_o  (latch_rdata),
      .wdata_q_o(latch_wdata_q)
  );

  cm_rf_1r1w_twin u_twin (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .test_en_i(test_en),
      .we_i     (we),
      .waddr_i  (waddr),
      .wdata_i  (wdata),
      .re_i     (re),
      .raddr_i  (raddr),
      .rdata_o  (twin_rdata),
      .wdata_q_o(twin_wdata_q)
  );

  // ===========================================================================
  // Comparison
  // ===========================================================================
  // Entries written since the last reset, cleared like the readers' own
  // valid bits. A write in the cycle before the reset may be lost.
  logic [DEPTH-1:0] written_q = '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (test_en) begin
      written_q <= '1;
    end else if (we) begin
      written_q[waddr] <= 1'b1;
    end
  end

  // Sampled at the clock edge, where the readers sample
  always_ff @(posedge clk) begin
    assert (latch_wdata_q == twin_wdata_q);
    if (rst_ni && re && written_q[raddr]) begin
      assert (latch_rdata == twin_rdata);
    end
  end

endmodule
