// =============================================================================
// cm_sys_tb_top.sv : MBIST, collars and fuse controller joined
// =============================================================================

module cm_sys_tb_top
  import cm_mbist_pkg::*;
  import cm_tb_cfg_pkg::*;
#(
    localparam int unsigned BIT_AW = $clog2(cm_fuse_pkg::FUSE_BITS),
    localparam int unsigned WORD_W = cm_fuse_pkg::WORD_W
) (
    input logic clk_i,

    // Resets: MBIST controller with its bus stages, fuse controller, collars
    input logic                mbist_rst_ni,
    input logic                fuse_rst_ni,
    input logic [NUM_MEMS-1:0] collar_rst_ni,

    // MBIST APB4 register port
    input  logic              mbist_psel_i,
    input  logic              mbist_penable_i,
    input  logic              mbist_pwrite_i,
    input  logic [APB_AW-1:0] mbist_paddr_i,
    input  logic [APB_DW-1:0] mbist_pwdata_i,
    input  logic [       3:0] mbist_pstrb_i,
    input  logic [       2:0] mbist_pprot_i,
    output logic [APB_DW-1:0] mbist_prdata_o,
    output logic              mbist_pready_o,
    output logic              mbist_pslverr_o,
    output logic              mbist_irq_o,

    // Fuse controller APB4 register port
    input  logic              fuse_psel_i,
    input  logic              fuse_penable_i,
    input  logic              fuse_pwrite_i,
    input  logic [APB_AW-1:0] fuse_paddr_i,
    input  logic [APB_DW-1:0] fuse_pwdata_i,
    input  logic [       3:0] fuse_pstrb_i,
    input  logic [       2:0] fuse_pprot_i,
    output logic [APB_DW-1:0] fuse_prdata_o,
    output logic              fuse_pready_o,
    output logic              fuse_pslverr_o,
    output logic              fuse_irq_o,

    // MBIST production pins and export stream
    input  logic start_i,
    output logic done_o,
    output logic go_o,
    output logic exp_valid_o,
    input  logic exp_ready_i,

    // Probes of the two joined streams
    output logic                         sig_valid_o,
    output logic                         sig_ready_o,
    output cm_signature_t                sig_o,
    output logic                         rep_valid_o,
    output logic                         rep_ready_o,
    output logic          [MEM_ID_W-1:0] rep_mem_o,
    output logic          [REPAIR_W-1:0] rep_repair_o,

    // Fuse controller status and distribute request
    output logic load_done_o,
    output logic load_ok_o,
    input  logic dist_req_i,
    input  logic test_en_i,

    // Fuse macro
    output logic [BIT_AW-1:0] fuse_addr_o,
    output logic              fuse_read_o,
    output logic              fuse_margin_o,
    output logic              fuse_pgm_en_o,
    output logic              fuse_pulse_o,
    input  logic [WORD_W-1:0] fuse_rdata_i,
    input  logic              fuse_supply_ok_i,

    // Collar functional ports
    input  logic [NUM_MEMS-1:0]             func_ce_i,
    input  logic [NUM_MEMS-1:0]             func_we_i,
    input  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_addr_i,
    input  logic [NUM_MEMS-1:0][DATA_W-1:0] func_wdata_i,
    output logic [NUM_MEMS-1:0][DATA_W-1:0] func_rdata_o,

    // Tables as built, for the harness's check
    output cm_fuse_pkg::cm_fuse_table_t fuse_table_o
);

  // ===========================================================================
  // Tables
  // ===========================================================================
  // The MBIST test table. Its memories are all present in a fuse table made
  // for it, so the small memories of the test table keep the runs short.
  localparam cm_mem_table_t TABLE = TEST_MEM_TABLE;
  localparam cm_tb_stage_map_t STAGE_AFTER = TEST_STAGE_AFTER;

  localparam cm_mem_table_t CHIP_MEM_TABLE = cm_mbist_chip_pkg::CHIP_MEM_TABLE;
  localparam cm_fuse_pkg::cm_fuse_table_t CHIP_FUSE_TABLE = cm_fuse_chip_pkg::CHIP_FUSE_TABLE;

  // Written out by hand, as the chip's fuse table is, so that the check
  // below compares two independent tables
  function automatic cm_fuse_pkg::cm_fuse_table_t test_fuse_table();
    cm_fuse_pkg::cm_fuse_table_t t;
    t     = '0;
    t[0]  = cm_fuse_pkg::fuse_entry(8, 3);
    t[2]  = cm_fuse_pkg::fuse_entry(8, 6);
    t[6]  = cm_fuse_pkg::fuse_entry(8, 6);
    t[11] = cm_fuse_pkg::fuse_entry(5, 7);
    t[19] = cm_fuse_pkg::fuse_entry(7, 8);
    t[31] = cm_fuse_pkg::fuse_entry(9, 4);
    return t;
  endfunction

  localparam cm_fuse_pkg::cm_fuse_table_t FUSE_TABLE = test_fuse_table();

  assign fuse_table_o = FUSE_TABLE;

  // Fuse entry of an MBIST entry: row bits are the address bits less the
  // column bits, IO bits are ceil(log2 W)
  function automatic cm_fuse_pkg::cm_fuse_cfg_t derived_entry(cm_mem_cfg_t m);
    cm_fuse_pkg::cm_fuse_cfg_t f;
    f = '0;
    if (m.present) begin
      f.present  = 1'b1;
      f.row_bits = 4'(int'(m.addr_bits) - int'(m.col_bits));
      f.io_bits  = 4'($clog2(int'(m.width)));
    end
    return f;
  endfunction

  function automatic bit same_entry(cm_fuse_pkg::cm_fuse_cfg_t a, cm_fuse_pkg::cm_fuse_cfg_t b);
    if (a.present != b.present) return 1'b0;
    if (!a.present) return 1'b1;
    return (a.row_bits == b.row_bits) && (a.io_bits == b.io_bits);
  endfunction

  // ===========================================================================
  // Table checks at elaboration
  // ===========================================================================
  // The table of this bench, and the chip's pair of tables
  for (genvar i = 0; i < NUM_MEMS; i++) begin : g_table_check
    if (!same_entry(FUSE_TABLE[i], derived_entry(TABLE[i]))) begin : g_test_bad
      $error(
          "memory %0d: fuse entry (present %0d, row %0d, io %0d) differs",
          i,
          FUSE_TABLE[i].present,
          FUSE_TABLE[i].row_bits,
          FUSE_TABLE[i].io_bits
      );
    end
    if (!same_entry(CHIP_FUSE_TABLE[i], derived_entry(CHIP_MEM_TABLE[i]))) begin : g_chip_bad
      $error(
          "chip memory %0d: fuse entry (present %0d, row %0d, io %0d) differs",
          i,
          CHIP_FUSE_TABLE[i].present,
          CHIP_FUSE_TABLE[i].row_bits,
          CHIP_FUSE_TABLE[i].io_bits
      );
    end
  end

  // The harness compares the MBIST table with its own copy at time zero
  import "DPI-C" context function void cm_sys_dpi_table_entry(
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

  initial begin
    for (int i = 0; i < NUM_MEMS; i++) begin
      cm_sys_dpi_table_entry(i, TABLE[i].present, 32'(TABLE[i].addr_bits), 32'(TABLE[i].col_bits),
                             32'(TABLE[i].width), 32'(TABLE[i].latency), 32'(TABLE[i].stages),
                             TABLE[i].row_swap, 32'(TABLE[i].row_xor), 32'(TABLE[i].col_xor),
                             32'(STAGE_AFTER[i]));
    end
  end

  // ===========================================================================
  // MBIST controller
  // ===========================================================================
  cm_tbus_sel_t                 ctrl_sel;
  cm_tbus_req_t                 ctrl_req;
  logic          [  DATA_W-1:0] ctrl_rdata;

  logic                         sig_valid;
  logic                         sig_ready;
  cm_signature_t                sig;
  logic                         rep_valid;
  logic                         rep_ready;
  logic          [MEM_ID_W-1:0] rep_mem;
  cm_repair_t                   rep_repair;

  cm_mbist_top #(
      .MEM_TABLE(TABLE)
  ) u_mbist (
      .clk_i        (clk_i),
      .rst_ni       (mbist_rst_ni),
      .psel_i       (mbist_psel_i),
      .penable_i    (mbist_penable_i),
      .pwrite_i     (mbist_pwrite_i),
      .paddr_i      (mbist_paddr_i),
      .pwdata_i     (mbist_pwdata_i),
      .pstrb_i      (mbist_pstrb_i),
      .pprot_i      (mbist_pprot_i),
      .prdata_o     (mbist_prdata_o),
      .pready_o     (mbist_pready_o),
      .pslverr_o    (mbist_pslverr_o),
      .irq_o        (mbist_irq_o),
      .start_i      (start_i),
      .done_o       (done_o),
      .go_o         (go_o),
      .tbus_sel_o   (ctrl_sel),
      .tbus_req_o   (ctrl_req),
      .tbus_rdata_i (ctrl_rdata),
      .exp_valid_o  (exp_valid_o),
      .exp_ready_i  (exp_ready_i),
      .exp_data_o   (),
      .exp_first_o  (),
      .exp_last_o   (),
      .sig_valid_o  (sig_valid),
      .sig_ready_i  (sig_ready),
      .sig_o        (sig),
      .fuse_valid_i (rep_valid),
      .fuse_ready_o (rep_ready),
      .fuse_mem_i   (rep_mem),
      .fuse_repair_i(rep_repair)
  );

  // ===========================================================================
  // Collars, bus stages and macros
  // ===========================================================================

  cm_tb_chain #(
      .TABLE      (TABLE),
      .STAGE_AFTER(STAGE_AFTER)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (mbist_rst_ni),
      .sel_i        (ctrl_sel),
      .req_i        (ctrl_req),
      .rdata_o      (ctrl_rdata),
      .collar_rst_ni(collar_rst_ni),
      .func_ce_i    (func_ce_i),
      .func_we_i    (func_we_i),
      .func_addr_i  (func_addr_i),
      .func_wdata_i (func_wdata_i),
      .func_rdata_o (func_rdata_o),
      .seg_sel_o    (),
      .seg_cmd_o    ()
  );

  // ===========================================================================
  // Fuse controller
  // ===========================================================================
  // Signature port into the signature input, repair output into the fuse port
  cm_fuse_top #(
      .FUSE_TABLE(FUSE_TABLE),
      .ARRAY_BITS(cm_fuse_pkg::FUSE_BITS)
  ) u_fuse (
      .clk_i           (clk_i),
      .rst_ni          (fuse_rst_ni),
      .test_en_i       (test_en_i),
      .psel_i          (fuse_psel_i),
      .penable_i       (fuse_penable_i),
      .pwrite_i        (fuse_pwrite_i),
      .paddr_i         (fuse_paddr_i),
      .pwdata_i        (fuse_pwdata_i),
      .pstrb_i         (fuse_pstrb_i),
      .pprot_i         (fuse_pprot_i),
      .prdata_o        (fuse_prdata_o),
      .pready_o        (fuse_pready_o),
      .pslverr_o       (fuse_pslverr_o),
      .irq_o           (fuse_irq_o),
      .sig_valid_i     (sig_valid),
      .sig_ready_o     (sig_ready),
      .sig_mem_i       (sig.mem_id),
      .sig_status_i    (cm_fuse_pkg::cm_sig_status_e'(sig.status)),
      .sig_repair_i    (sig.repair),
      .rep_valid_o     (rep_valid),
      .rep_ready_i     (rep_ready),
      .rep_mem_o       (rep_mem),
      .rep_repair_o    (rep_repair),
      .load_done_o     (load_done_o),
      .load_ok_o       (load_ok_o),
      .dist_req_i      (dist_req_i),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_read_o     (fuse_read_o),
      .fuse_margin_o   (fuse_margin_o),
      .fuse_pgm_en_o   (fuse_pgm_en_o),
      .fuse_pulse_o    (fuse_pulse_o),
      .fuse_rdata_i    (fuse_rdata_i),
      .fuse_supply_ok_i(fuse_supply_ok_i)
  );

  // ===========================================================================
  // Probes
  // ===========================================================================
  assign sig_valid_o  = sig_valid;
  assign sig_ready_o  = sig_ready;
  assign sig_o        = sig;
  assign rep_valid_o  = rep_valid;
  assign rep_ready_o  = rep_ready;
  assign rep_mem_o    = rep_mem;
  assign rep_repair_o = rep_repair;

endmodule
