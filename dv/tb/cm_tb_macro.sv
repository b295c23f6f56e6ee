// =============================================================================
// cm_tb_macro.sv : repairable macro shell around the C++ model
// =============================================================================

module cm_tb_macro
  import cm_mbist_pkg::*;
#(
    parameter int unsigned MEM_ID = 0,
    parameter cm_mem_cfg_t CFG    = '0
) (
    input logic clk_i,

    // Macro ports
    input  logic                                ce_i,
    input  logic                                we_i,
    input  logic [CFG.addr_bits-1:0]            addr_i,
    input  logic [    CFG.width-1:0]            wdata_i,
    output logic [    CFG.width-1:0]            rdata_o,
    input  logic [              1:0]            row_en_i,
    input  logic [              1:0][ROW_W-1:0] row_i,
    input  logic [              1:0]            io_en_i,
    input  logic [              1:0][ IO_W-1:0] io_pos_i,

    // Collar inputs, for the port check
    input cm_tbus_sel_t                     mon_sel_i,
    input cm_tbus_req_t                     mon_req_i,
    input logic                             mon_rst_ni,
    input logic                             mon_func_ce_i,
    input logic                             mon_func_we_i,
    input logic         [CFG.addr_bits-1:0] mon_func_addr_i,
    input logic         [    CFG.width-1:0] mon_func_wdata_i
);

  localparam int unsigned W = 32'(CFG.width);
  localparam int unsigned L = 32'(CFG.latency);

  import "DPI-C" context function void cm_dpi_macro_init(
    input int unsigned mem_id,
    input bit          present,
    input int unsigned addr_bits,
    input int unsigned col_bits,
    input int unsigned width,
    input int unsigned latency,
    input int unsigned stages,
    input bit          row_swap,
    input int unsigned row_xor,
    input int unsigned col_xor
  );

  import "DPI-C" context function void cm_dpi_macro_cycle(
    input  int unsigned                  mem_id,
    input  bit                           ce,
    input  bit                           we,
    input  int unsigned                  addr,
    input  bit              [DATA_W-1:0] wdata,
    input  longint unsigned              repair,
    input  bit              [       7:0] mon_sel,
    input  bit              [       1:0] mon_cmd,
    input  int unsigned                  mon_addr,
    input  bit              [DATA_W-1:0] mon_data,
    input  bit                           mon_rst_n,
    input  bit                           mon_func_ce,
    input  bit                           mon_func_we,
    input  int unsigned                  mon_func_addr,
    input  bit              [DATA_W-1:0] mon_func_wdata,
    output bit              [DATA_W-1:0] rdata
  );

  // ===========================================================================
  // Array access
  // ===========================================================================
  cm_repair_t                repair;
  logic       [  L:1]        valid_q;
  logic       [  L:1][W-1:0] data_q;
  logic       [W-1:0]        hold_q;

  assign repair.row_en = row_en_i;
  assign repair.row    = row_i;
  assign repair.io_en  = io_en_i;
  assign repair.io_pos = io_pos_i;

  initial begin
    cm_dpi_macro_init(MEM_ID, CFG.present, 32'(CFG.addr_bits), 32'(CFG.col_bits), 32'(CFG.width),
                      32'(CFG.latency), 32'(CFG.stages), CFG.row_swap, 32'(CFG.row_xor),
                      32'(CFG.col_xor));
  end

  // The model is accessed with the values of the cycle that ends at this edge
  always @(posedge clk_i) begin
    bit [DATA_W-1:0] data;
    cm_dpi_macro_cycle(MEM_ID, ce_i, we_i, 32'(addr_i), DATA_W'(wdata_i), 64'(repair), mon_sel_i,
                       mon_req_i.cmd, 32'(mon_req_i.addr), mon_req_i.data, mon_rst_ni,
                       mon_func_ce_i, mon_func_we_i, 32'(mon_func_addr_i),
                       DATA_W'(mon_func_wdata_i), data);
    valid_q[1] <= ce_i && !we_i;
    data_q[1]  <= data[W-1:0];
    hold_q     <= rdata_o;
  end

  // ===========================================================================
  // Read latency
  // ===========================================================================
  for (genvar k = 2; k <= L; k++) begin : g_lat
    always @(posedge clk_i) begin
      valid_q[k] <= valid_q[k-1];
      data_q[k]  <= data_q[k-1];
    end
  end

  assign rdata_o = valid_q[L] ? data_q[L] : hold_q;

endmodule
