// =============================================================================
// cm_tb_top.sv : controller, collars, bus stages and macro models
// =============================================================================

module cm_tb_top
  import cm_mbist_pkg::*;
  import cm_tb_cfg_pkg::*;
#(
    parameter int unsigned TABLE_SEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 register port
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    input  logic [       2:0] pprot_i,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    output logic              irq_o,

    // Production pins
    input  logic start_i,
    output logic done_o,
    output logic go_o,

    // Export stream and signature
    output logic                exp_valid_o,
    input  logic                exp_ready_i,
    output logic          [3:0] exp_data_o,
    output logic                exp_first_o,
    output logic                exp_last_o,
    output logic                sig_valid_o,
    input  logic                sig_ready_i,
    output cm_signature_t       sig_o,

    // Fuse port
    input  logic                      fuse_valid_i,
    output logic                      fuse_ready_o,
    input  logic       [MEM_ID_W-1:0] fuse_mem_i,
    input  cm_repair_t                fuse_repair_i,

    // Collar resets and functional ports
    input  logic [NUM_MEMS-1:0]             collar_rst_ni,
    input  logic [NUM_MEMS-1:0]             func_ce_i,
    input  logic [NUM_MEMS-1:0]             func_we_i,
    input  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_addr_i,
    input  logic [NUM_MEMS-1:0][DATA_W-1:0] func_wdata_i,
    output logic [NUM_MEMS-1:0][DATA_W-1:0] func_rdata_o,

    // Bus probes
    output cm_tbus_sel_t                     tbus_sel_o,
    output cm_tbus_req_t                     tbus_req_o,
    output logic         [  DATA_W-1:0]      tbus_rdata_o,
    output logic         [NUM_MEMS-1:0][7:0] seg_sel_o,
    output logic         [NUM_MEMS-1:0][1:0] seg_cmd_o
);

  localparam cm_mem_table_t TABLE = (TABLE_SEL == 0) ? TEST_MEM_TABLE :
      cm_mbist_chip_pkg::CHIP_MEM_TABLE;
  localparam cm_tb_stage_map_t STAGE_AFTER = (TABLE_SEL == 0) ? TEST_STAGE_AFTER : CHIP_STAGE_AFTER;

  import "DPI-C" context function void cm_dpi_table_entry(
    input int unsigned table_sel,
    input int unsigned index,
    input bit          present,
    input int unsigned addr_bits,
    input int unsigned col_bits,
    input int unsigned width,
    input int unsigned latency,
    input int unsigned stages,
    input bit          row_swap,
    input int unsigned row_xor,
    input int unsigned col_xor,
    input int unsigned stage_after
  );

  // ===========================================================================
  // Table check
  // ===========================================================================
  initial begin
    for (int i = 0; i < NUM_MEMS; i++) begin
      cm_dpi_table_entry(TABLE_SEL, i, TABLE[i].present, 32'(TABLE[i].addr_bits),
                         32'(TABLE[i].col_bits), 32'(TABLE[i].width), 32'(TABLE[i].latency),
                         32'(TABLE[i].stages), TABLE[i].row_swap, 32'(TABLE[i].row_xor),
                         32'(TABLE[i].col_xor), 32'(STAGE_AFTER[i]));
    end
  end

  // ===========================================================================
  // Controller
  // ===========================================================================
  cm_tbus_sel_t              ctrl_sel;
  cm_tbus_req_t              ctrl_req;
  logic         [DATA_W-1:0] ctrl_rdata;

  cm_mbist_top #(
      .MEM_TABLE(TABLE)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o),
      .start_i      (start_i),
      .done_o       (done_o),
      .go_o         (go_o),
      .tbus_sel_o   (ctrl_sel),
      .tbus_req_o   (ctrl_req),
      .tbus_rdata_i (ctrl_rdata),
      .exp_valid_o  (exp_valid_o),
      .exp_ready_i  (exp_ready_i),
      .exp_data_o   (exp_data_o),
      .exp_first_o  (exp_first_o),
      .exp_last_o   (exp_last_o),
      .sig_valid_o  (sig_valid_o),
      .sig_ready_i  (sig_ready_i),
      .sig_o        (sig_o),
      .fuse_valid_i (fuse_valid_i),
      .fuse_ready_o (fuse_ready_o),
      .fuse_mem_i   (fuse_mem_i),
      .fuse_repair_i(fuse_repair_i)
  );

  assign tbus_sel_o   = ctrl_sel;
  assign tbus_req_o   = ctrl_req;
  assign tbus_rdata_o = ctrl_rdata;

  // ===========================================================================
  // Collars, bus stages and macros
  // ===========================================================================
  cm_tb_chain #(
      .TABLE      (TABLE),
      .STAGE_AFTER(STAGE_AFTER)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sel_i        (ctrl_sel),
      .req_i        (ctrl_req),
      .rdata_o      (ctrl_rdata),
      .collar_rst_ni(collar_rst_ni),
      .func_ce_i    (func_ce_i),
      .func_we_i    (func_we_i),
      .func_addr_i  (func_addr_i),
      .func_wdata_i (func_wdata_i),
      .func_rdata_o (func_rdata_o),
      .seg_sel_o    (seg_sel_o),
      .seg_cmd_o    (seg_cmd_o)
  );

endmodule
