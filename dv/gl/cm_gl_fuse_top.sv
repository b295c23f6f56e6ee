// =============================================================================
// cm_gl_fuse_top.sv : fuse controller netlist behind the RTL port list
// =============================================================================

`include "cm_assert.svh"

// The module takes the fuse controller's own name, so that the testbench top
// binds its instance to the netlist unchanged. The netlist was synthesized
// with the default parameters, and any other value is refused at elaboration.
module cm_fuse_top
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter  cm_fuse_table_t FUSE_TABLE        = cm_fuse_chip_pkg::CHIP_FUSE_TABLE,
    parameter  int unsigned    ARRAY_BITS        = FUSE_BITS,
    parameter  int unsigned    T_READ_RESET      = 4,
    parameter  int unsigned    T_PULSE_RESET     = 640,
    parameter  int unsigned    T_SETUP_RESET     = 64,
    parameter  int unsigned    T_HOLD_RESET      = 64,
    parameter  int unsigned    PULSE_LIMIT_RESET = 3,
    localparam int unsigned    BIT_AW            = unsigned'($clog2(ARRAY_BITS))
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

    // Repair signature input
    input  logic                          sig_valid_i,
    output logic                          sig_ready_o,
    input  logic           [MEM_ID_W-1:0] sig_mem_i,
    input  cm_sig_status_e                sig_status_i,
    input  cm_repair_t                    sig_repair_i,

    // Repair output
    output logic                      rep_valid_o,
    input  logic                      rep_ready_i,
    output logic       [MEM_ID_W-1:0] rep_mem_o,
    output cm_repair_t                rep_repair_o,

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
    input  logic              fuse_supply_ok_i
);

  // Synthesized parameters
  `CM_STATIC_ASSERT(g_chip_table_only, FUSE_TABLE == cm_fuse_chip_pkg::CHIP_FUSE_TABLE)
  `CM_STATIC_ASSERT(g_array_bits, ARRAY_BITS == FUSE_BITS)
  `CM_STATIC_ASSERT(g_read_timing, T_READ_RESET == 4)
  `CM_STATIC_ASSERT(g_pulse_timing, T_PULSE_RESET == 640 && PULSE_LIMIT_RESET == 3)
  `CM_STATIC_ASSERT(g_pgm_timing, T_SETUP_RESET == 64 && T_HOLD_RESET == 64)

  logic [REPAIR_W-1:0] rep_repair;

  assign rep_repair_o = cm_repair_t'(rep_repair);

  cm_fuse_top_netlist u_netlist (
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
      .sig_status_i    (sig_status_i),
      .sig_repair_i    (sig_repair_i),
      .rep_valid_o     (rep_valid_o),
      .rep_ready_i     (rep_ready_i),
      .rep_mem_o       (rep_mem_o),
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

endmodule
