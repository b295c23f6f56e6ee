// =============================================================================
// cm_mbist_collar.sv : memory collar with test access and repair
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_collar
  import cm_mbist_pkg::*;
#(
    parameter  int unsigned MEM_ID = 0,
    parameter  cm_mem_cfg_t CFG    = mem_entry(8, 0, 8, 1, 0, 1'b0, 0, 0),
    localparam int unsigned W      = int'(CFG.width),
    localparam int unsigned AW     = int'(CFG.addr_bits)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Functional port
    input  logic                                 func_ce_i,
    input  logic                                 func_we_i,
    input  logic         [    AW-1:0]            func_addr_i,
    input  logic         [     W-1:0]            func_wdata_i,
    output logic         [     W-1:0]            func_rdata_o,
    // Test bus
    input  cm_tbus_sel_t                         tbus_sel_i,
    // Only the low address and data bits reach the macro.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cm_tbus_req_t                         tbus_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [DATA_W-1:0]            ret_i,
    output logic         [DATA_W-1:0]            ret_o,
    // Macro
    output logic                                 mem_ce_o,
    output logic                                 mem_we_o,
    output logic         [    AW-1:0]            mem_addr_o,
    output logic         [     W-1:0]            mem_wdata_o,
    input  logic         [     W-1:0]            mem_rdata_i,
    output logic         [       1:0]            mem_row_en_o,
    output logic         [       1:0][ROW_W-1:0] mem_row_o,
    output logic         [       1:0]            mem_io_en_o,
    output logic         [       1:0][ IO_W-1:0] mem_io_pos_o
);

  localparam int unsigned LAT = int'(CFG.latency);

  // ===========================================================================
  // Spare placements of the overrides
  // ===========================================================================
  function automatic logic [ROW_W-1:0] phys_row(logic [ROW_W-1:0] row);
    logic [ROW_W-1:0] result;
    result = row;
    if (CFG.row_swap) begin
      result[1:0] = {result[0], result[1]};
    end
    return result ^ CFG.row_xor;
  endfunction

  function automatic cm_repair_t placement(logic [ROW_W-1:0] first_row, logic [IO_W-1:0] io_pos);
    cm_repair_t result;
    result.row_en    = 2'b11;
    result.row[0]    = phys_row(first_row);
    result.row[1]    = phys_row(first_row + ROW_W'(1'b1));
    result.io_en     = 2'b11;
    result.io_pos[0] = io_pos;
    result.io_pos[1] = io_pos;
    return result;
  endfunction

  localparam cm_repair_t PLACE_SPARE_A = placement(ROW_W'(0), IO_W'(W - 2));
  localparam cm_repair_t PLACE_SPARE_B = placement(ROW_W'(2), IO_W'(0));

  // ===========================================================================
  // Reset and mode
  // ===========================================================================
  logic rst_n;
  logic test_mode;
  logic test_read;
  logic test_write;
  logic repair_load;

  cm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign test_mode   = rst_n && tbus_sel_i.test_en && (tbus_sel_i.mem_id == MEM_ID_W'(MEM_ID));
  assign test_read   = test_mode && (tbus_req_i.cmd == CMD_READ);
  assign test_write  = test_mode && (tbus_req_i.cmd == CMD_WRITE);
  assign repair_load = (tbus_req_i.cmd == CMD_REPAIR) && (tbus_sel_i.mem_id == MEM_ID_W'(MEM_ID));

  // ===========================================================================
  // Macro access
  // ===========================================================================
  always_comb begin
    if (test_mode) begin
      mem_ce_o    = test_read || test_write;
      mem_we_o    = test_write;
      mem_addr_o  = tbus_req_i.addr[AW-1:0];
      mem_wdata_o = tbus_req_i.data[W-1:0];
    end else begin
      mem_ce_o    = func_ce_i && rst_n;
      mem_we_o    = func_we_i;
      mem_addr_o  = func_addr_i;
      mem_wdata_o = func_wdata_i;
    end
  end

  assign func_rdata_o = mem_rdata_i;

  // ===========================================================================
  // Return channel
  // ===========================================================================
  // Bit k is set k + 1 cycles after a test-mode read
  logic [LAT-1:0] read_q;
  logic           ret_own;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= LAT'({read_q, test_read});
    end
  end

  assign ret_own = read_q[LAT-1];
  assign ret_o   = ret_i | (DATA_W'(mem_rdata_i) & {DATA_W{ret_own}});

  // ===========================================================================
  // Repair
  // ===========================================================================
  cm_repair_t repair_q;
  cm_repair_t repair;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      repair_q <= '0;
    end else if (repair_load) begin
      repair_q <= tbus_req_i.data[REPAIR_W-1:0];
    end
  end

  always_comb begin
    repair = repair_q;
    if (test_mode) begin
      unique case (tbus_sel_i.ovr)
        OVR_NONE:    repair = '0;
        OVR_SPARE_A: repair = PLACE_SPARE_A;
        OVR_SPARE_B: repair = PLACE_SPARE_B;
        OVR_FUNC:    repair = repair_q;
      endcase
    end
  end

  assign mem_row_en_o = repair.row_en;
  assign mem_row_o    = repair.row;
  assign mem_io_en_o  = repair.io_en;
  assign mem_io_pos_o = repair.io_pos;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_STATIC_ASSERT(s_mem_id, MEM_ID < NUM_MEMS)
  `CM_STATIC_ASSERT(s_width, W >= 8 && W <= DATA_W)
  `CM_STATIC_ASSERT(s_addr_bits, AW >= 8 && AW <= ADDR_W)
  `CM_STATIC_ASSERT(s_latency, LAT >= 1 && LAT <= 3)
  `CM_STATIC_ASSERT(s_rows, AW - 32'(CFG.col_bits) >= 32'd2)
  `CM_STATIC_ASSERT(s_row_xor, (CFG.row_xor >> (AW - 32'(CFG.col_bits))) == '0)

  `CM_ASSERT_KNOWN(a_sel_known, tbus_sel_i, clk_i, rst_ni && rst_n)
  `CM_ASSERT_KNOWN(a_cmd_known, tbus_req_i.cmd, clk_i, rst_ni && rst_n)
  `CM_ASSERT(a_func_ignored_in_test, test_mode |-> mem_ce_o == (test_read || test_write), clk_i,
             rst_ni && rst_n)
  `CM_ASSERT(a_bus_ignored_outside_test, !test_mode |-> mem_ce_o == func_ce_i, clk_i,
             rst_ni && rst_n)
  `CM_ASSERT(a_func_ignored_in_reset, !rst_n |-> !mem_ce_o, clk_i, 1'b1)
  `CM_ASSERT(a_ret_own_read_only, ret_o != ret_i |-> $past(test_read, LAT), clk_i, rst_ni && rst_n)
  `CM_ASSERT(a_ret_zero_in_reset, !rst_n |-> ret_o == ret_i, clk_i, rst_ni)
  `CM_ASSERT(a_repair_on_load_only, $changed(repair_q) |-> $past(repair_load), clk_i,
             rst_ni && rst_n)
  `CM_ASSERT(a_repair_func_outside_test, !test_mode |-> repair == repair_q, clk_i, rst_ni && rst_n)

  `CM_COVER(c_read_burst, test_read && read_q[0], clk_i, rst_ni && rst_n)
  `CM_COVER(c_repair_load, repair_load, clk_i, rst_ni && rst_n)
  `CM_COVER(c_repair_load_no_test, repair_load && !tbus_sel_i.test_en, clk_i, rst_ni && rst_n)
  `CM_COVER(c_spare_a_access, test_mode && tbus_sel_i.ovr == OVR_SPARE_A && mem_ce_o, clk_i,
            rst_ni && rst_n)
  `CM_COVER(c_spare_b_access, test_mode && tbus_sel_i.ovr == OVR_SPARE_B && mem_ce_o, clk_i,
            rst_ni && rst_n)
  `CM_COVER(c_func_in_test, test_mode && func_ce_i, clk_i, rst_ni && rst_n)

endmodule
