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
    // Only width, latency and stages are used.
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
    input  logic         [DATA_W-1:0] tbus_rdata_i,
    output cm_op_tag_t                ret_tag_o,
    output logic         [DATA_W-1:0] ret_data_o,
    output logic                      busy_o
);

  // Tags wait in LINE_DEPTH registers ahead of the return tag register, which
  // together make the MAX_RT stages of the longest round trip.
  localparam int unsigned LINE_DEPTH = MAX_RT - 1;
  localparam int unsigned TAP_W = $clog2(LINE_DEPTH);

  // ===========================================================================
  // Request
  // ===========================================================================
  // Write data is masked per byte, which costs one AND gate per bit. Bits
  // from W up to the next byte boundary pass, and the collar ignores them.
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTES = DATA_W / BYTE_W;
  localparam int unsigned BCOUNT_W = $clog2(BYTES + 1);

  logic                        is_write;
  logic         [BCOUNT_W-1:0] byte_count;
  logic         [   BYTES-1:0] byte_en;
  logic         [  DATA_W-1:0] write_mask;
  cm_tbus_req_t                req_d;

  assign is_write   = tag_i.kind == OP_WRITE;
  assign byte_count = BCOUNT_W'(mem_cfg_i.width[WIDTH_W-1:3]) + BCOUNT_W'(|mem_cfg_i.width[2:0]);

  always_comb begin
    for (int unsigned h = 0; h < BYTES; h++) begin
      byte_en[h] = is_write && (BCOUNT_W'(h) < byte_count);
      write_mask[h*BYTE_W+:BYTE_W] = {BYTE_W{byte_en[h]}};
    end
  end

  always_comb begin
    req_d      = '0;
    req_d.data = wdata_i & write_mask;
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
  // Bus and return registers
  // ===========================================================================
  cm_tbus_sel_t                  sel_q;
  cm_tbus_req_t                  req_q;
  cm_op_tag_t   [LINE_DEPTH-1:0] line_d;
  cm_op_tag_t   [LINE_DEPTH-1:0] line_q;
  cm_op_tag_t                    ret_tag_q;
  logic         [    DATA_W-1:0] ret_data_q;
  logic         [     TAP_W-1:0] tap;

  // Round trip minus the bus register and the return tag register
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
      sel_q      <= '0;
      req_q      <= '0;
      line_q     <= '0;
      ret_tag_q  <= '0;
      ret_data_q <= '0;
    end else begin
      sel_q      <= sel_i;
      req_q      <= req_d;
      line_q     <= line_d;
      ret_tag_q  <= line_q[tap];
      ret_data_q <= tbus_rdata_i;
    end
  end

  assign tbus_sel_o = sel_q;
  assign tbus_req_o = req_q;
  assign ret_tag_o  = ret_tag_q;
  assign ret_data_o = ret_data_q;

  // ===========================================================================
  // Busy
  // ===========================================================================
  logic [LINE_DEPTH-1:0] line_busy;

  always_comb begin
    for (int unsigned k = 0; k < LINE_DEPTH; k++) begin
      line_busy[k] = line_q[k].kind != OP_NONE;
    end
  end

  assign busy_o = (req_q.cmd == CMD_REPAIR) || (ret_tag_q.kind != OP_NONE) || (|line_busy);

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
  `CM_ASSERT(a_tap_range, tap <= TAP_W'(LINE_DEPTH - 1), clk_i, rst_ni)
  `CM_ASSERT(a_tap_stable, tap_hold |=> $stable(tap), clk_i, rst_ni)
  `CM_ASSERT(a_sel_change_idle, $changed(sel_q) |-> req_q.cmd == CMD_IDLE, clk_i, rst_ni)

  `CM_COVER(c_read_burst, line_q[0].kind == OP_READ && line_q[1].kind == OP_READ, clk_i, rst_ni)
  `CM_COVER(c_repair_load, req_q.cmd == CMD_REPAIR, clk_i, rst_ni)
  `CM_COVER(c_longest_trip, ret_tag_q.kind == OP_READ && tap == TAP_W'(LINE_DEPTH - 1), clk_i,
            rst_ni)
`endif

endmodule
