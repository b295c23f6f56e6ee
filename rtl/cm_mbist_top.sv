// =============================================================================
// cm_mbist_top.sv : MBIST controller top level
// =============================================================================

`include "cm_assert.svh"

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

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                             rst_n;

  cm_cfg_t                          cfg;
  logic                             start;
  logic                             abort;
  logic                             ucode_we;
  logic            [  UCODE_AW-1:0] ucode_addr;
  cm_uc_word_t                      ucode_wdata;
  cm_uc_word_t                      ucode_rdata;
  cm_status_t                       status;
  cm_result_e      [  NUM_MEMS-1:0] result;
  cm_signature_t                    last_sig;
  logic            [           3:0] spare_health;
  logic                             regs_pready;
  logic                             ev_record;
  logic                             ev_partial;
  logic                             ev_group;
  logic            [  MEM_ID_W-1:0] mem_id;
  cm_mem_cfg_t                      mem_cfg;
  // Only the mode of the configuration sampled at start is used here
  // verilator lint_off UNUSEDSIGNAL
  cm_cfg_t                          run_cfg;
  // verilator lint_on UNUSEDSIGNAL
  cm_tbus_sel_t                     sel;
  cm_seq_op_t                       seq_op;
  logic                             addr_last;
  logic                             read_credit;
  logic            [INFLIGHT_W-1:0] inflight;
  logic                             rload;
  cm_repair_t                       rload_value;
  logic                             pipe_busy;
  logic                             mem_start;
  logic                             analyze;
  logic                             analyze_done;
  cm_bira_result_t                  bira_result;
  cm_repair_t                       repair_value;
  logic                             sig_offer;
  cm_result_e                       sig_status;
  logic                             sig_done;
  logic                             seq_fuse_ready;
  cm_op_tag_t                       op_tag;
  logic            [    ADDR_W-1:0] op_addr;
  logic            [    DATA_W-1:0] op_wdata;
  cm_op_tag_t                       ret_tag;
  logic                             tbus_busy;
  cm_cmp_out_t                      cmp_out;
  cm_fsum_t                         fsum;
  logic                             cmp_busy;
  logic                             ev_fail;
  logic                             bira_credit;
  logic                             bira_busy;
  logic                             rep_sig_valid;
  logic                             cam_credit;
  logic                             cam_busy;
  logic                             rec_valid;
  logic                             rec_ready;
  cm_cam_rec_t                      rec;
  logic            [    CAM_AW-1:0] syn_index;
  logic            [    DATA_W-1:0] syn;
  logic                             exp_valid;
  logic                             exp_busy;

  // ===========================================================================
  // Reset
  // ===========================================================================
  cm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Register port
  // ===========================================================================

  cm_mbist_regs #(
      .MEM_TABLE(MEM_TABLE)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rst_pin_ni    (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (regs_pready),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .start_pin_i   (start_i),
      .cfg_o         (cfg),
      .start_o       (start),
      .abort_o       (abort),
      .ucode_we_o    (ucode_we),
      .ucode_addr_o  (ucode_addr),
      .ucode_wdata_o (ucode_wdata),
      .ucode_rdata_i (ucode_rdata),
      .status_i      (status),
      .result_i      (result),
      .last_sig_i    (last_sig),
      .spare_health_i(spare_health),
      .ev_fail_i     (ev_fail),
      .ev_record_i   (ev_record),
      .ev_partial_i  (ev_partial),
      .ev_group_i    (ev_group)
  );

  assign done_o       = status.done;
  assign go_o         = status.go;

  // Handshakes are gated by the internal reset, which changes only at a clock
  // edge, so a neighbour never sees one fall between edges. Until the edge at
  // which it asserts, a transfer completes as out of reset.
  assign pready_o     = regs_pready && rst_n;
  assign fuse_ready_o = seq_fuse_ready && rst_n;
  assign sig_valid_o  = rep_sig_valid && rst_n;
  assign exp_valid_o  = exp_valid && rst_n;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  cm_mbist_seq #(
      .MEM_TABLE(MEM_TABLE)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (start),
      .abort_i       (abort),
      .cfg_i         (cfg),
      .status_o      (status),
      .result_o      (result),
      .ucode_we_i    (ucode_we),
      .ucode_addr_i  (ucode_addr),
      .ucode_wdata_i (ucode_wdata),
      .ucode_rdata_o (ucode_rdata),
      .mem_id_o      (mem_id),
      .mem_cfg_o     (mem_cfg),
      .run_cfg_o     (run_cfg),
      .sel_o         (sel),
      .op_o          (seq_op),
      .addr_last_i   (addr_last),
      .read_credit_i (read_credit),
      .inflight_o    (inflight),
      .read_retire_i (cmp_out.valid && cmp_out.read),
      .cmp_fail_i    (cmp_out.valid && cmp_out.fail),
      .cmp_run_i     (cmp_out.run),
      .pipe_busy_i   (pipe_busy),
      .bus_busy_i    (tbus_busy || cmp_busy),
      .rload_o       (rload),
      .rload_value_o (rload_value),
      .mem_start_o   (mem_start),
      .analyze_o     (analyze),
      .analyze_done_i(analyze_done),
      .bira_result_i (bira_result),
      .repair_value_i(repair_value),
      .sig_offer_o   (sig_offer),
      .sig_status_o  (sig_status),
      .sig_done_i    (sig_done),
      .fuse_valid_i  (fuse_valid_i && rst_n),
      .fuse_ready_o  (seq_fuse_ready),
      .fuse_mem_i    (fuse_mem_i),
      .fuse_repair_i (fuse_repair_i)
  );

  // ===========================================================================
  // Address and write data
  // ===========================================================================

  cm_mbist_addr u_addr (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .mem_cfg_i(mem_cfg),
      .op_i     (seq_op),
      .last_o   (addr_last),
      .tag_o    (op_tag),
      .addr_o   (op_addr)
  );

  cm_mbist_bkg u_bkg_write (
      .bkg_i (op_tag.bkg),
      .pol_i (op_tag.pol),
      .data_o(op_wdata)
  );

  // ===========================================================================
  // Test bus master
  // ===========================================================================

  cm_mbist_tbus u_tbus (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .mem_cfg_i    (mem_cfg),
      .sel_i        (sel),
      .tag_i        (op_tag),
      .addr_i       (op_addr),
      .wdata_i      (op_wdata),
      .rload_i      (rload),
      .rload_value_i(rload_value),
      .tbus_sel_o   (tbus_sel_o),
      .tbus_req_o   (tbus_req_o),
      .ret_tag_o    (ret_tag),
      .busy_o       (tbus_busy)
  );

  // ===========================================================================
  // Comparator
  // ===========================================================================

  cm_mbist_cmp u_cmp (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .mem_cfg_i(mem_cfg),
      .tag_i    (ret_tag),
      .rdata_i  (tbus_rdata_i),
      .out_o    (cmp_out),
      .fsum_o   (fsum),
      .busy_o   (cmp_busy)
  );

  assign ev_fail = cmp_out.valid && cmp_out.fail;

  // ===========================================================================
  // Redundancy analyzer and repair unit
  // ===========================================================================

  cm_mbist_bira u_bira (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .mem_start_i(mem_start),
      .mem_cfg_i  (mem_cfg),
      .fsum_i     (fsum),
      .inflight_i (inflight),
      .credit_o   (bira_credit),
      .analyze_i  (analyze),
      .done_o     (analyze_done),
      .result_o   (bira_result),
      .busy_o     (bira_busy)
  );

  cm_mbist_rep u_rep (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (start),
      .mem_id_i      (mem_id),
      .mem_cfg_i     (mem_cfg),
      .result_i      (bira_result),
      .repair_o      (repair_value),
      .offer_i       (sig_offer),
      .status_i      (sig_status),
      .sig_valid_o   (rep_sig_valid),
      .sig_ready_i   (sig_ready_i),
      .sig_o         (sig_o),
      .offer_done_o  (sig_done),
      .abort_i       (abort),
      .last_sig_o    (last_sig),
      .spare_health_o(spare_health)
  );

  // ===========================================================================
  // Syndrome CAM and exporter
  // ===========================================================================

  cm_mbist_cam u_cam (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .active_i   (run_cfg.mode == MODE_ANALYSIS),
      .mem_cfg_i  (mem_cfg),
      .cmp_i      (cmp_out),
      .inflight_i (inflight),
      .credit_o   (cam_credit),
      .abort_i    (abort),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready),
      .rec_o      (rec),
      .syn_index_i(syn_index),
      .syn_o      (syn),
      .busy_o     (cam_busy)
  );

  cm_mbist_exp u_exp (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .mem_id_i    (mem_id),
      .mem_cfg_i   (mem_cfg),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .syn_index_o (syn_index),
      .syn_i       (syn),
      .abort_i     (abort),
      .exp_valid_o (exp_valid),
      .exp_ready_i (exp_ready_i),
      .exp_data_o  (exp_data_o),
      .exp_first_o (exp_first_o),
      .exp_last_o  (exp_last_o),
      .ev_record_o (ev_record),
      .ev_partial_o(ev_partial),
      .ev_group_o  (ev_group),
      .busy_o      (exp_busy)
  );

  assign read_credit = cam_credit && bira_credit;
  assign pipe_busy   = tbus_busy || cmp_busy || bira_busy || cam_busy || exp_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_inflight_bound, inflight <= INFLIGHT_W'(MAX_INFLIGHT), clk_i, rst_n)

  // Checked here rather than in the sequencer, because the bound holds only for
  // the pipeline of this block. The sequencer's unit bench retires reads one
  // cycle later than the comparator does.
`ifndef SYNTHESIS
  localparam int unsigned RT_FIXED = 2;
  localparam int unsigned INFLIGHT_MARGIN = 2;

  logic [INFLIGHT_W-1:0] round_trip;

  assign round_trip = INFLIGHT_W'(mem_cfg.latency) + INFLIGHT_W'(mem_cfg.stages) +
      INFLIGHT_W'(RT_FIXED);
`endif

  `CM_ASSERT(a_inflight_round_trip, inflight <= round_trip + INFLIGHT_W'(INFLIGHT_MARGIN), clk_i,
             rst_n)

  `CM_ASSERT_KNOWN(a_sel_known, tbus_sel_o, clk_i, rst_n)
  `CM_ASSERT(a_done_go, go_o |-> done_o, clk_i, rst_n)

  `CM_ASSERT(a_apb_enable_drop, psel_i && penable_i && pready_o |=> !penable_i, clk_i,
             rst_n && rst_ni)

  // The drain between phases relies on every operation below the sequencer
  // showing in pipe_busy
  `CM_ASSERT(a_busy_covers_compare, cmp_out.valid |-> pipe_busy, clk_i, rst_n)

endmodule
