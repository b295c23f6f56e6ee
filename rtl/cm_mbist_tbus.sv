// =============================================================================
// cm_mbist_tbus.sv : test bus master and read return alignment
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_tbus
  import cm_mbist_pkg::*;
(
    input  logic                      clk_i,
    // Also sampled by the disable condition of the assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only latency and stages are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cm_mem_cfg_t               mem_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cm_tbus_sel_t              sel_i,
    input  cm_op_tag_t                tag_i,
    input  logic         [ADDR_W-1:0] addr_i,
    input  logic         [DATA_W-1:0] wdata_i,
    input  logic                      rload_i,
    input  cm_repair_t                rload_value_i,
    output cm_tbus_sel_t              tbus_sel_o,
    output cm_tbus_req_t              tbus_req_o,
    output cm_op_tag_t                ret_tag_o,
    output logic                      busy_o
);

  // Tags wait in LINE_DEPTH registers ahead of the comparator's return
  // register, which together make the MAX_RT stages of the longest round trip.
  localparam int unsigned LINE_DEPTH = MAX_RT - 1;
  localparam int unsigned TAP_W = $clog2(LINE_DEPTH);
  localparam int unsigned TAG_W = $bits(cm_op_tag_t);

  // ===========================================================================
  // Request
  // ===========================================================================
  // Write data goes out unmasked. Collars use it only for writes, and only
  // bits below W, and idle operations carry the zero background.
  cm_tbus_req_t req_d;

  always_comb begin
    req_d      = '0;
    req_d.data = wdata_i;
    case (tag_i.kind)
      OP_READ: begin
        req_d.cmd  = CMD_READ;
        req_d.addr = addr_i;
      end
      OP_WRITE: begin
        req_d.cmd  = CMD_WRITE;
        req_d.addr = addr_i;
      end
      OP_NONE: ;
      default: ;
    endcase

    if (rload_i) begin
      req_d.cmd                = CMD_REPAIR;
      req_d.data[REPAIR_W-1:0] = rload_value_i;
    end
  end

  // ===========================================================================
  // Bus registers and tag line
  // ===========================================================================
  cm_tbus_sel_t                  sel_q;
  cm_tbus_req_t                  req_q;
  cm_op_tag_t   [LINE_DEPTH-1:0] line_d;
  cm_op_tag_t   [LINE_DEPTH-1:0] line_q;
  logic         [     TAP_W-1:0] tap;

  // Round trip minus the bus register and the return register
  assign tap = TAP_W'(mem_cfg_i.latency) + TAP_W'(mem_cfg_i.stages);

  // A tag that has passed the tap turns idle, so that a longer round trip
  // for the next memory cannot bring it back.
  always_comb begin
    line_d[0] = tag_i;
    for (int unsigned k = 1; k < LINE_DEPTH; k++) begin
      line_d[k] = line_q[k-1];
      if (TAP_W'(k) > tap) begin
        line_d[k].kind = OP_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q  <= '0;
      req_q  <= '0;
      line_q <= '0;
    end else begin
      sel_q  <= sel_i;
      req_q  <= req_d;
      line_q <= line_d;
    end
  end

  assign tbus_sel_o = sel_q;
  assign tbus_req_o = req_q;

  // The tap is held as a registered one-hot select, so the line output is an
  // AND-OR of a few cells per bit. It changes only with the memory under
  // test, while the line is empty.
  logic [LINE_DEPTH-1:0] tap_sel_q;
  logic [     TAG_W-1:0] tap_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_sel_q <= '0;
    end else begin
      for (int unsigned k = 0; k < LINE_DEPTH; k++) begin
        tap_sel_q[k] <= tap == TAP_W'(k);
      end
    end
  end

  always_comb begin
    tap_tag = '0;
    for (int unsigned k = 0; k < LINE_DEPTH; k++) begin
      tap_tag = tap_tag | (TAG_W'(line_q[k]) & {TAG_W{tap_sel_q[k]}});
    end
  end

  assign ret_tag_o = cm_op_tag_t'(tap_tag);

  // ===========================================================================
  // Busy
  // ===========================================================================
  logic [LINE_DEPTH-1:0] line_busy;

  always_comb begin
    for (int unsigned k = 0; k < LINE_DEPTH; k++) begin
      line_busy[k] = line_q[k].kind != OP_NONE;
    end
  end

  assign busy_o = (req_q.cmd == CMD_REPAIR) || (|line_busy);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic tap_hold;

  always_comb begin
    tap_hold = tag_i.kind != OP_NONE;
    for (int unsigned k = 0; k < LINE_DEPTH; k++) begin
      if (TAP_W'(k) < tap && line_q[k].kind != OP_NONE) begin
        tap_hold = 1'b1;
      end
    end
  end

  `CM_ASSERT_KNOWN(a_kind_known, tag_i.kind, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_rload_known, rload_i, clk_i, rst_ni)
  `CM_ASSERT(a_kind_legal, tag_i.kind inside {OP_NONE, OP_READ, OP_WRITE}, clk_i, rst_ni)
  `CM_ASSERT(a_rload_alone, rload_i |-> tag_i.kind == OP_NONE, clk_i, rst_ni)
  `CM_ASSERT(a_wdata_idle, tag_i.kind == OP_NONE |-> wdata_i == '0, clk_i, rst_ni)
  `CM_ASSERT(a_tap_range, tap <= TAP_W'(LINE_DEPTH - 1), clk_i, rst_ni)
  `CM_ASSERT(a_tap_stable, tap_hold |=> $stable(tap), clk_i, rst_ni)
  `CM_ASSERT(a_tap_sel_settled, tap_hold |-> tap_sel_q == LINE_DEPTH'(1'b1) << tap, clk_i, rst_ni)
  `CM_ASSERT(a_sel_change_idle, $changed(sel_q) |-> req_q.cmd == CMD_IDLE, clk_i, rst_ni)

  `CM_COVER(c_read_burst, line_q[0].kind == OP_READ && line_q[1].kind == OP_READ, clk_i, rst_ni)
  `CM_COVER(c_repair_load, req_q.cmd == CMD_REPAIR, clk_i, rst_ni)
  `CM_COVER(c_longest_trip, ret_tag_o.kind == OP_READ && tap == TAP_W'(LINE_DEPTH - 1), clk_i,
            rst_ni)
`endif

endmodule
