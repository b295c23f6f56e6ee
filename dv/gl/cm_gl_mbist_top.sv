// =============================================================================
// cm_gl_mbist_top.sv : controller netlist behind the RTL port list
// =============================================================================

`include "cm_assert.svh"

// The module takes the controller's own name, so that the testbench top binds
// its instance to the netlist unchanged. The netlist was synthesized with the
// default memory table, and any other table is refused at elaboration.
module cm_mbist_top
  import cm_mbist_pkg::*;
#(
    parameter cm_mem_table_t MEM_TABLE = cm_mbist_chip_pkg::CHIP_MEM_TABLE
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

    // Test bus
    output cm_tbus_sel_t              tbus_sel_o,
    output cm_tbus_req_t              tbus_req_o,
    input  logic         [DATA_W-1:0] tbus_rdata_i,

    // Diagnosis export stream
    output logic       exp_valid_o,
    input  logic       exp_ready_i,
    output logic [3:0] exp_data_o,
    output logic       exp_first_o,
    output logic       exp_last_o,

    // Repair signature to the fuse controller
    output logic          sig_valid_o,
    input  logic          sig_ready_i,
    output cm_signature_t sig_o,

    // Repair value from the fuse controller
    input  logic                      fuse_valid_i,
    output logic                      fuse_ready_o,
    input  logic       [MEM_ID_W-1:0] fuse_mem_i,
    input  cm_repair_t                fuse_repair_i
);

  `CM_STATIC_ASSERT(g_chip_table_only, MEM_TABLE == cm_mbist_chip_pkg::CHIP_MEM_TABLE)

  cm_mbist_top_netlist u_netlist (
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
      .tbus_sel_o   (tbus_sel_o),
      .tbus_req_o   (tbus_req_o),
      .tbus_rdata_i (tbus_rdata_i),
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

endmodule
