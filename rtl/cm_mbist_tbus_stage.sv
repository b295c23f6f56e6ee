// =============================================================================
// cm_mbist_tbus_stage.sv : register stage on the test bus
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_tbus_stage
  import cm_mbist_pkg::*;
#(
    parameter bit REQ_STAGE = 1'b0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  cm_tbus_sel_t              sel_i,
    input  cm_tbus_req_t              req_i,
    output cm_tbus_sel_t              sel_o,
    output cm_tbus_req_t              req_o,
    input  logic         [DATA_W-1:0] ret_i,
    output logic         [DATA_W-1:0] ret_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Synchronized here as in the controller, so the stage registers clear at
  // the same edge as the controller's bus registers.
  logic rst_n;

  cm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Return channel
  // ===========================================================================
  logic [DATA_W-1:0] ret_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ret_q <= '0;
    end else begin
      ret_q <= ret_i;
    end
  end

  assign ret_o = ret_q;

  // ===========================================================================
  // Selection and request
  // ===========================================================================
  if (REQ_STAGE) begin : g_req_stage
    cm_tbus_sel_t sel_q;
    cm_tbus_req_t req_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        sel_q <= '0;
        req_q <= '0;
      end else begin
        sel_q <= sel_i;
        req_q <= req_i;
      end
    end

    assign sel_o = sel_q;
    assign req_o = req_q;

    `CM_ASSERT(a_req_delay, $past(rst_n) |-> req_o == $past(req_i), clk_i, rst_ni && rst_n)
  end else begin : g_req_wire
    assign sel_o = sel_i;
    assign req_o = req_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_ret_delay, $past(rst_n) |-> ret_o == $past(ret_i), clk_i, rst_ni && rst_n)
  `CM_ASSERT_KNOWN(a_sel_known, sel_o, clk_i, rst_ni && rst_n)
  `CM_ASSERT_KNOWN(a_cmd_known, req_o.cmd, clk_i, rst_ni && rst_n)

endmodule
