// =============================================================================
// cm_tb_ratio_top.sv : three 128 Kb memories for the compression ratio
// =============================================================================

module cm_tb_ratio_top
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 register port
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    output logic              done_o,

    // Export stream
    output logic       exp_valid_o,
    input  logic       exp_ready_i,
    output logic [3:0] exp_data_o,
    output logic       exp_first_o,
    output logic       exp_last_o
);

  // ===========================================================================
  // Memory table
  // ===========================================================================
  // 2K x 64, 1K x 128 and 512 x 256, column mux 2, no permutation
  function automatic cm_mem_table_t ratio_table();
    cm_mem_table_t t;
    t    = '0;
    t[0] = mem_entry(11, 1, 64, 1, 0, 1'b0, 'h0, 'h0);
    t[1] = mem_entry(10, 1, 128, 1, 0, 1'b0, 'h0, 'h0);
    t[2] = mem_entry(9, 1, 256, 1, 0, 1'b0, 'h0, 'h0);
    return t;
  endfunction

  localparam cm_mem_table_t TABLE = ratio_table();

  // ===========================================================================
  // Controller
  // ===========================================================================
  cm_tbus_sel_t               sel;
  cm_tbus_req_t               req;
  logic          [DATA_W-1:0] rdata;
  logic                       go_unused;
  logic                       irq_unused;
  logic                       sig_valid_unused;
  cm_signature_t              sig_unused;
  logic                       fuse_ready_unused;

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
      .pprot_i      (3'b000),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_unused),
      .start_i      (1'b0),
      .done_o       (done_o),
      .go_o         (go_unused),
      .tbus_sel_o   (sel),
      .tbus_req_o   (req),
      .tbus_rdata_i (rdata),
      .exp_valid_o  (exp_valid_o),
      .exp_ready_i  (exp_ready_i),
      .exp_data_o   (exp_data_o),
      .exp_first_o  (exp_first_o),
      .exp_last_o   (exp_last_o),
      .sig_valid_o  (sig_valid_unused),
      .sig_ready_i  (1'b1),
      .sig_o        (sig_unused),
      .fuse_valid_i (1'b0),
      .fuse_ready_o (fuse_ready_unused),
      .fuse_mem_i   ('0),
      .fuse_repair_i('0)
  );

  // ===========================================================================
  // Collars and macros
  // ===========================================================================
  logic [NUM_MEMS-1:0][DATA_W-1:0] func_rdata_unused;
  logic [NUM_MEMS-1:0][       7:0] seg_sel_unused;
  logic [NUM_MEMS-1:0][       1:0] seg_cmd_unused;

  cm_tb_chain #(
      .TABLE(TABLE)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sel_i        (sel),
      .req_i        (req),
      .rdata_o      (rdata),
      .collar_rst_ni({NUM_MEMS{rst_ni}}),
      .func_ce_i    ('0),
      .func_we_i    ('0),
      .func_addr_i  ('0),
      .func_wdata_i ('0),
      .func_rdata_o (func_rdata_unused),
      .seg_sel_o    (seg_sel_unused),
      .seg_cmd_o    (seg_cmd_unused)
  );

endmodule
