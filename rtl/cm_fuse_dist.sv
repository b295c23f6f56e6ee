// =============================================================================
// cm_fuse_dist.sv : repair output stream from the image
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_dist
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NUM_MEMS-1:0] pending_i,

    // Image reads; the pending bit is cleared in the grant cycle
    output logic                      rd_req_o,
    output logic       [MEM_ID_W-1:0] rd_mem_o,
    input  logic                      rd_gnt_i,
    input  cm_repair_t                rd_value_i,

    output logic held_o,

    output logic                      rep_valid_o,
    input  logic                      rep_ready_i,
    output logic       [MEM_ID_W-1:0] rep_mem_o,
    output cm_repair_t                rep_repair_o
);

  // ===========================================================================
  // Lowest pending entry
  // ===========================================================================
  logic [MEM_ID_W-1:0] lowest;

  always_comb begin
    lowest = '0;
    for (int i = NUM_MEMS - 1; i >= 0; i--) begin
      if (pending_i[i]) begin
        lowest = MEM_ID_W'(unsigned'(i));
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  logic                      rep_valid_q;
  logic       [MEM_ID_W-1:0] rep_mem_q;
  cm_repair_t                rep_repair_q;
  logic                      transfer;

  assign rd_req_o = !rep_valid_q && (pending_i != '0);
  assign rd_mem_o = lowest;
  assign transfer = rep_valid_q && rep_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_q <= 1'b0;
    end else if (rd_gnt_i) begin
      rep_valid_q <= 1'b1;
    end else if (transfer) begin
      rep_valid_q <= 1'b0;
    end
  end

  // Payload, loaded in the grant cycle, and in reset for a simulator that
  // sees no falling reset edge
  cm_gated_reg #(
      .WIDTH(REPAIR_W + MEM_ID_W)
  ) u_payload (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rd_gnt_i || !rst_ni),
      .d_i   ({rd_mem_o, rd_value_i}),
      .q_o   ({rep_mem_q, rep_repair_q})
  );

  assign held_o       = rep_valid_q;
  assign rep_valid_o  = rep_valid_q;
  assign rep_mem_o    = rep_mem_q;
  assign rep_repair_o = rep_repair_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT_HANDSHAKE(a_rep_output, rep_valid_o, rep_ready_i, {rep_mem_o, rep_repair_o}, clk_i,
                       rst_ni)

  // Image port
  `CM_ASSERT(a_grant_request, rd_gnt_i |-> rd_req_o, clk_i, rst_ni)
  `CM_ASSERT(
      a_request_lowest,
      rd_req_o |-> pending_i[rd_mem_o] && ((pending_i & ~({NUM_MEMS{1'b1}} << rd_mem_o)) == '0),
      clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_request_known, rd_req_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_valid_known, rep_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_payload_known, rep_valid_o ? {rep_mem_o, rep_repair_o} : '0, clk_i, rst_ni)

  `CM_COVER(c_held, rep_valid_o && !rep_ready_i, clk_i, rst_ni)
  `CM_COVER(c_grant_after_transfer, $past(transfer) && rd_gnt_i, clk_i, rst_ni)
  `CM_COVER(c_request_waits, rd_req_o && !rd_gnt_i, clk_i, rst_ni)

endmodule
