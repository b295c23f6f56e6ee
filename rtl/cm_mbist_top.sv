// =============================================================================
// cm_mbist_top.sv : MBIST controller top level
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_top
  import cm_mbist_pkg::*;
#(
  parameter cm_mem_table_t MEM_TABLE = cm_mbist_chip_pkg::CHIP_MEM_TABLE
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // APB4 register port
  input  logic                 psel_i,
  input  logic                 penable_i,
  input  logic                 pwrite_i,
  input  logic [APB_AW-1:0]    paddr_i,
  input  logic [APB_DW-1:0]    pwdata_i,
  input  logic [3:0]           pstrb_i,
  input  logic [2:0]           pprot_i,
  output logic [APB_DW-1:0]    prdata_o,
  output logic                 pready_o,
  output logic                 pslverr_o,
  output logic                 irq_o,

  // Production pins
  input  logic                 start_i,
  output logic                 done_o,
  output logic                 go_o,

  // Test bus
  output cm_tbus_sel_t         tbus_sel_o,
  output cm_tbus_req_t         tbus_req_o,
  input  logic [DATA_W-1:0]    tbus_rdata_i,

  // Diagnosis export stream
  output logic                 exp_valid_o,
  input  logic                 exp_ready_i,
  output logic [3:0]           exp_data_o,
  output logic                 exp_first_o,
  output logic                 exp_last_o,

  // Repair signature to the fuse controller
  output logic                 sig_valid_o,
  input  logic                 sig_ready_i,
  output cm_signature_t        sig_o,

  // Repair value from the fuse controller
  input  logic                 fuse_valid_i,
  output logic                 fuse_ready_o,
  input  logic [MEM_ID_W-1:0]  fuse_mem_i,
  input  cm_repair_t           fuse_repair_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  cm_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Register port
  // ===========================================================================
  cm_cfg_t                   cfg;
  logic                      start;
  logic                      abort;
  logic                      ucode_we;
  logic [UCODE_AW-1:0]       ucode_addr;
  cm_uc_word_t               ucode_wdata;
  cm_uc_word_t               ucode_rdata;
  cm_status_t                status;
  cm_result_e [NUM_MEMS-1:0] result;
  cm_signature_t             last_sig;
  logic [3:0]                spare_health;

  cm_mbist_regs #(
    .MEM_TABLE (MEM_TABLE)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .irq_o          (irq_o),
    .start_pin_i    (start_i),
    .cfg_o          (cfg),
    .start_o        (start),
    .abort_o        (abort),
    .ucode_we_o     (ucode_we),
    .ucode_addr_o   (ucode_addr),
    .ucode_wdata_o  (ucode_wdata),
    .ucode_rdata_i  (ucode_rdata),
    .status_i       (status),
    .result_i       (result),
    .last_sig_i     (last_sig),
    .spare_health_i (spare_health),
    .ev_fail_i      (ev_fail),
    .ev_record_i    (1'b0),
    .ev_partial_i   (1'b0),
    .ev_group_i     (1'b0)
  );

  assign done_o = status.done;
  assign go_o   = status.go;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  logic [MEM_ID_W-1:0]   mem_id;
  cm_mem_cfg_t           mem_cfg;
  cm_cfg_t               run_cfg;
  cm_tbus_sel_t          sel;
  cm_seq_op_t            seq_op;
  logic                  addr_last;
  logic                  read_credit;
  logic [INFLIGHT_W-1:0] inflight;
  logic                  rload;
  cm_repair_t            rload_value;
  logic                  pipe_busy;
  logic                  mem_start;
  logic                  analyze;
  logic                  analyze_done;
  cm_bira_result_t       bira_result;
  cm_repair_t            repair_value;
  logic                  sig_offer;
  cm_result_e            sig_status;
  logic                  sig_done;

  cm_mbist_seq #(
    .MEM_TABLE (MEM_TABLE)
  ) u_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .start_i        (start),
    .abort_i        (abort),
    .cfg_i          (cfg),
    .status_o       (status),
    .result_o       (result),
    .ucode_we_i     (ucode_we),
    .ucode_addr_i   (ucode_addr),
    .ucode_wdata_i  (ucode_wdata),
    .ucode_rdata_o  (ucode_rdata),
    .mem_id_o       (mem_id),
    .mem_cfg_o      (mem_cfg),
    .run_cfg_o      (run_cfg),
    .sel_o          (sel),
    .op_o           (seq_op),
    .addr_last_i    (addr_last),
    .read_credit_i  (read_credit),
    .inflight_o     (inflight),
    .read_retire_i  (cmp_out.valid && cmp_out.read),
    .cmp_fail_i     (cmp_out.valid && cmp_out.fail),
    .cmp_run_i      (cmp_out.run),
    .pipe_busy_i    (pipe_busy),
    .rload_o        (rload),
    .rload_value_o  (rload_value),
    .mem_start_o    (mem_start),
    .analyze_o      (analyze),
    .analyze_done_i (analyze_done),
    .bira_result_i  (bira_result),
    .repair_value_i (repair_value),
    .sig_offer_o    (sig_offer),
    .sig_status_o   (sig_status),
    .sig_done_i     (sig_done),
    .fuse_valid_i   (fuse_valid_i),
    .fuse_ready_o   (fuse_ready_o),
    .fuse_mem_i     (fuse_mem_i),
    .fuse_repair_i  (fuse_repair_i)
  );

  // ===========================================================================
  // Address and write data
  // ===========================================================================
  cm_op_tag_t        op_tag;
  logic [ADDR_W-1:0] op_addr;
  logic [DATA_W-1:0] op_wdata;

  cm_mbist_addr u_addr (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .mem_cfg_i (mem_cfg),
    .op_i      (seq_op),
    .last_o    (addr_last),
    .tag_o     (op_tag),
    .addr_o    (op_addr)
  );

  cm_mbist_bkg u_bkg_write (
    .bkg_i  (op_tag.bkg),
    .pol_i  (op_tag.pol),
    .data_o (op_wdata)
  );

  // ===========================================================================
  // Test bus master
  // ===========================================================================
  cm_op_tag_t        ret_tag;
  logic [DATA_W-1:0] ret_data;
  logic              tbus_busy;

  cm_mbist_tbus u_tbus (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .mem_cfg_i      (mem_cfg),
    .sel_i          (sel),
    .tag_i          (op_tag),
    .addr_i         (op_addr),
    .wdata_i        (op_wdata),
    .rload_i        (rload),
    .rload_value_i  (rload_value),
    .tbus_sel_o     (tbus_sel_o),
    .tbus_req_o     (tbus_req_o),
    .tbus_rdata_i   (tbus_rdata_i),
    .ret_tag_o      (ret_tag),
    .ret_data_o     (ret_data),
    .busy_o         (tbus_busy)
  );

  // ===========================================================================
  // Comparator
  // ===========================================================================
  logic [DATA_W-1:0]    expect_data;
  cm_cmp_out_t          cmp_out;
  cm_fsum_t             fsum;
  logic                 cmp_busy;
  logic [1:0]           mr_io_en;
  logic [1:0][IO_W-1:0] mr_io;
  logic                 ev_fail;

  cm_mbist_bkg u_bkg_expect (
    .bkg_i  (ret_tag.bkg),
    .pol_i  (ret_tag.pol),
    .data_o (expect_data)
  );

  cm_mbist_cmp u_cmp (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .mem_cfg_i (mem_cfg),
    .tag_i     (ret_tag),
    .rdata_i   (ret_data),
    .expect_i  (expect_data),
    .mr_io_en_i(mr_io_en),
    .mr_io_i   (mr_io),
    .out_o     (cmp_out),
    .fsum_o    (fsum),
    .busy_o    (cmp_busy)
  );

  assign ev_fail = cmp_out.valid && cmp_out.fail;

  // ===========================================================================
  // Analyzer and repair unit
  // ===========================================================================
  // Not built yet: no must-repair columns, no read credit taken, and every
  // analysis ends at once with the memory unrepairable.
  assign mr_io_en     = '0;
  assign mr_io        = '0;
  assign read_credit  = 1'b1;
  assign analyze_done = analyze;
  assign bira_result  = '0;
  assign sig_done     = sig_offer;
  assign repair_value = '0;
  assign last_sig     = '0;
  assign spare_health = '0;
  assign sig_valid_o  = 1'b0;
  assign sig_o        = '0;

  // ===========================================================================
  // Diagnosis path
  // ===========================================================================
  // Not built yet: the export stream stays idle.
  assign exp_valid_o = 1'b0;
  assign exp_data_o  = '0;
  assign exp_first_o = 1'b0;
  assign exp_last_o  = 1'b0;

  assign pipe_busy = tbus_busy || cmp_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_inflight_bound, inflight <= INFLIGHT_W'(MAX_INFLIGHT), clk_i, rst_n)
  `CM_ASSERT_KNOWN(a_sel_known, tbus_sel_o, clk_i, rst_n)
  `CM_ASSERT(a_done_go, go_o |-> done_o, clk_i, rst_n)

endmodule
