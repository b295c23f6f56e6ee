// =============================================================================
// cm_fuse_tb_top.sv : fuse controller with its fuse table
// =============================================================================

module cm_fuse_tb_top
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned TABLE_SEL         = 0,
    parameter  int unsigned ARRAY_BITS        = FUSE_BITS,
    parameter  int unsigned T_READ_RESET      = 4,
    parameter  int unsigned T_PULSE_RESET     = 640,
    parameter  int unsigned T_SETUP_RESET     = 64,
    parameter  int unsigned T_HOLD_RESET      = 64,
    parameter  int unsigned PULSE_LIMIT_RESET = 3,
    localparam int unsigned BIT_AW            = $clog2(FUSE_BITS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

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

    // Signature input
    input  logic                sig_valid_i,
    output logic                sig_ready_o,
    input  logic [MEM_ID_W-1:0] sig_mem_i,
    input  logic [         1:0] sig_status_i,
    input  logic [REPAIR_W-1:0] sig_repair_i,

    // Repair output
    output logic                rep_valid_o,
    input  logic                rep_ready_i,
    output logic [MEM_ID_W-1:0] rep_mem_o,
    output logic [REPAIR_W-1:0] rep_repair_o,

    // Power-up status
    output logic load_done_o,
    output logic load_ok_o,
    input  logic dist_req_i,

    // Fuse macro
    output logic [BIT_AW-1:0] fuse_addr_o,
    output logic              fuse_read_o,
    output logic              fuse_margin_o,
    output logic              fuse_pgm_en_o,
    output logic              fuse_pulse_o,
    input  logic [WORD_W-1:0] fuse_rdata_i,
    input  logic              fuse_supply_ok_i,

    // Fuse table as built, for the harness's table check
    output cm_fuse_table_t table_o
);

  // ===========================================================================
  // Fuse tables
  // ===========================================================================
  // The test table leaves every seventh memory from ID 3 absent and spreads
  // the field widths over 1 to 14 row bits and 1 to 8 IO bits.
  function automatic cm_fuse_table_t test_table();
    cm_fuse_table_t t;
    for (int i = 0; i < NUM_MEMS; i++) begin
      t[i] = fuse_entry(1 + (i * 5) % 14, 1 + (i * 3) % 8);
      t[i].present = (i % 7) != 3;
    end
    return t;
  endfunction

  localparam cm_fuse_table_t TABLE = (TABLE_SEL == 0) ? cm_fuse_chip_pkg::CHIP_FUSE_TABLE :
      test_table();

  assign table_o = TABLE;

  // ===========================================================================
  // Fuse address
  // ===========================================================================
  // A smaller array has a narrower bit address, given to the harness on the
  // full width
  localparam int unsigned ARRAY_AW = $clog2(ARRAY_BITS);

  logic [ARRAY_AW-1:0] fuse_addr;

  assign fuse_addr_o = BIT_AW'(fuse_addr);

  // ===========================================================================
  // Controller
  // ===========================================================================
  cm_fuse_top #(
      .FUSE_TABLE       (TABLE),
      .ARRAY_BITS       (ARRAY_BITS),
      .T_READ_RESET     (T_READ_RESET),
      .T_PULSE_RESET    (T_PULSE_RESET),
      .T_SETUP_RESET    (T_SETUP_RESET),
      .T_HOLD_RESET     (T_HOLD_RESET),
      .PULSE_LIMIT_RESET(PULSE_LIMIT_RESET)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .sig_valid_i     (sig_valid_i),
      .sig_ready_o     (sig_ready_o),
      .sig_mem_i       (sig_mem_i),
      .sig_status_i    (cm_sig_status_e'(sig_status_i)),
      .sig_repair_i    (cm_repair_t'(sig_repair_i)),
      .rep_valid_o     (rep_valid_o),
      .rep_ready_i     (rep_ready_i),
      .rep_mem_o       (rep_mem_o),
      .rep_repair_o    (rep_repair_o),
      .load_done_o     (load_done_o),
      .load_ok_o       (load_ok_o),
      .dist_req_i      (dist_req_i),
      .fuse_addr_o     (fuse_addr),
      .fuse_read_o     (fuse_read_o),
      .fuse_margin_o   (fuse_margin_o),
      .fuse_pgm_en_o   (fuse_pgm_en_o),
      .fuse_pulse_o    (fuse_pulse_o),
      .fuse_rdata_i    (fuse_rdata_i),
      .fuse_supply_ok_i(fuse_supply_ok_i)
  );

endmodule
