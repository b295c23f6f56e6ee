// =============================================================================
// cm_seq_tb.sv : sequencer alone, with flat ports for the C++ bench
// =============================================================================

module cm_seq_tb
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic                  start_i,
    input  logic                  abort_i,
    input  logic                  cfg_mode_i,
    input  logic                  cfg_alg_i,
    input  logic                  cfg_repair_en_i,
    input  logic                  cfg_spare_en_i,
    input  logic [  NUM_MEMS-1:0] cfg_mem_en_i,
    input  logic [   PAUSE_W-1:0] cfg_pause_len_i,
    output logic                  st_busy_o,
    output logic                  st_done_o,
    output logic                  st_go_o,
    output logic                  st_aborted_o,
    output logic [  MEM_ID_W-1:0] st_cur_mem_o,
    output logic [           3:0] st_phase_o,
    output logic [     ERR_W-1:0] st_err_o,
    output logic [2*NUM_MEMS-1:0] result_o,
    output logic                  rc_mode_o,
    output logic                  rc_alg_o,
    output logic                  rc_repair_en_o,
    output logic                  rc_spare_en_o,
    output logic [  NUM_MEMS-1:0] rc_mem_en_o,
    output logic [   PAUSE_W-1:0] rc_pause_len_o,

    // Microcode store
    input  logic                ucode_we_i,
    input  logic [UCODE_AW-1:0] ucode_addr_i,
    input  logic [ UCODE_W-1:0] ucode_wdata_i,
    output logic [ UCODE_W-1:0] ucode_rdata_o,

    // Memory and selection
    output logic [MEM_ID_W-1:0] mem_id_o,
    output logic                mc_present_o,
    output logic [         3:0] mc_addr_bits_o,
    output logic [         1:0] mc_col_bits_o,
    output logic [ WIDTH_W-1:0] mc_width_o,
    output logic [         1:0] mc_latency_o,
    output logic [         1:0] mc_stages_o,
    output logic                sel_test_en_o,
    output logic [MEM_ID_W-1:0] sel_mem_id_o,
    output logic [         1:0] sel_ovr_o,

    // Operation
    output logic [       1:0] op_kind_o,
    output logic              op_pol_o,
    output logic [ BKG_W-1:0] op_bkg_o,
    output logic [       1:0] op_run_o,
    output logic [ELEM_W-1:0] op_elem_o,
    output logic [RPOS_W-1:0] op_rpos_o,
    output logic              op_order_o,
    output logic              op_step_o,
    output logic              op_first_o,
    output logic              op_adv_o,
    output logic              op_last_elem_o,
    input  logic              addr_last_i,

    // Pipeline stand-ins
    input  logic                  read_credit_i,
    output logic [INFLIGHT_W-1:0] inflight_o,
    input  logic                  read_retire_i,
    input  logic                  cmp_fail_i,
    input  logic [           1:0] cmp_run_i,
    input  logic                  pipe_busy_i,

    // Repair flow
    output logic                rload_o,
    output logic [REPAIR_W-1:0] rload_value_o,
    output logic                mem_start_o,
    output logic                analyze_o,
    input  logic                analyze_done_i,
    input  logic                bira_repairable_i,
    input  logic                bira_needs_repair_i,
    input  logic [         3:0] bira_bad_spares_i,
    input  logic [REPAIR_W-1:0] repair_value_i,
    output logic                sig_offer_o,
    output logic [         1:0] sig_status_o,
    input  logic                sig_done_i,

    // Fuse port
    input  logic                fuse_valid_i,
    output logic                fuse_ready_o,
    input  logic [MEM_ID_W-1:0] fuse_mem_i,
    input  logic [REPAIR_W-1:0] fuse_repair_i
);

  // ===========================================================================
  // Memory table
  // ===========================================================================
  function automatic cm_mem_table_t seq_table();
    cm_mem_table_t t;
    t     = '{default: '0};
    t[0]  = mem_entry(8, 0, 8, 1, 0, 1'b1, 'h05a, 'h0);
    t[2]  = mem_entry(8, 2, 16, 2, 1, 1'b0, 'h013, 'h2);
    t[5]  = mem_entry(9, 1, 256, 3, 0, 1'b1, 'h0c3, 'h1);
    t[9]  = mem_entry(8, 3, 36, 2, 3, 1'b0, 'h006, 'h5);
    t[31] = mem_entry(8, 1, 8, 3, 3, 1'b1, 'h0a5, 'h1);
    return t;
  endfunction

  localparam cm_mem_table_t SEQ_TABLE = seq_table();

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  cm_cfg_t                        cfg;
  cm_status_t                     status;
  cm_result_e      [NUM_MEMS-1:0] result;
  cm_uc_word_t                    ucode_wdata;
  cm_uc_word_t                    ucode_rdata;
  cm_mem_cfg_t                    mem_cfg;
  cm_cfg_t                        run_cfg;
  cm_tbus_sel_t                   sel;
  cm_seq_op_t                     op;
  cm_repair_t                     rload_value;
  cm_bira_result_t                bira_result;
  cm_repair_t                     repair_value;
  cm_result_e                     sig_status;
  cm_repair_t                     fuse_repair;

  assign cfg.mode                 = cm_mode_e'(cfg_mode_i);
  assign cfg.alg                  = cm_alg_e'(cfg_alg_i);
  assign cfg.repair_en            = cfg_repair_en_i;
  assign cfg.spare_en             = cfg_spare_en_i;
  assign cfg.mem_en               = cfg_mem_en_i;
  assign cfg.pause_len            = cfg_pause_len_i;

  assign ucode_wdata              = cm_uc_word_t'(ucode_wdata_i);
  assign repair_value             = cm_repair_t'(repair_value_i);
  assign fuse_repair              = cm_repair_t'(fuse_repair_i);

  // Analysis result: the spare rows and IOs follow the repair value
  assign bira_result.repairable   = bira_repairable_i;
  assign bira_result.needs_repair = bira_needs_repair_i;
  assign bira_result.bad_spares   = bira_bad_spares_i;
  assign bira_result.row_used     = repair_value.row_en;
  assign bira_result.row          = repair_value.row;
  assign bira_result.io_used      = repair_value.io_en;
  assign bira_result.io           = repair_value.io_pos;

  cm_mbist_seq #(
      .MEM_TABLE(SEQ_TABLE)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .abort_i       (abort_i),
      .cfg_i         (cfg),
      .status_o      (status),
      .result_o      (result),
      .ucode_we_i    (ucode_we_i),
      .ucode_addr_i  (ucode_addr_i),
      .ucode_wdata_i (ucode_wdata),
      .ucode_rdata_o (ucode_rdata),
      .mem_id_o      (mem_id_o),
      .mem_cfg_o     (mem_cfg),
      .run_cfg_o     (run_cfg),
      .sel_o         (sel),
      .op_o          (op),
      .addr_last_i   (addr_last_i),
      .read_credit_i (read_credit_i),
      .inflight_o    (inflight_o),
      .read_retire_i (read_retire_i),
      .cmp_fail_i    (cmp_fail_i),
      .cmp_run_i     (cm_run_e'(cmp_run_i)),
      .pipe_busy_i   (pipe_busy_i),
      .bus_busy_i    (pipe_busy_i),
      .rload_o       (rload_o),
      .rload_value_o (rload_value),
      .mem_start_o   (mem_start_o),
      .analyze_o     (analyze_o),
      .analyze_done_i(analyze_done_i),
      .bira_result_i (bira_result),
      .repair_value_i(repair_value),
      .sig_offer_o   (sig_offer_o),
      .sig_status_o  (sig_status),
      .sig_done_i    (sig_done_i),
      .fuse_valid_i  (fuse_valid_i),
      .fuse_ready_o  (fuse_ready_o),
      .fuse_mem_i    (fuse_mem_i),
      .fuse_repair_i (fuse_repair)
  );

  // ===========================================================================
  // Flat outputs
  // ===========================================================================
  assign st_busy_o      = status.busy;
  assign st_done_o      = status.done;
  assign st_go_o        = status.go;
  assign st_aborted_o   = status.aborted;
  assign st_cur_mem_o   = status.cur_mem;
  assign st_phase_o     = status.phase;
  assign st_err_o       = status.err;
  assign result_o       = result;
  assign ucode_rdata_o  = ucode_rdata;

  assign mc_present_o   = mem_cfg.present;
  assign mc_addr_bits_o = mem_cfg.addr_bits;
  assign mc_col_bits_o  = mem_cfg.col_bits;
  assign mc_width_o     = mem_cfg.width;
  assign mc_latency_o   = mem_cfg.latency;
  assign mc_stages_o    = mem_cfg.stages;

  assign sel_test_en_o  = sel.test_en;
  assign sel_mem_id_o   = sel.mem_id;
  assign sel_ovr_o      = sel.ovr;

  assign op_kind_o      = op.kind;
  assign op_pol_o       = op.pol;
  assign op_bkg_o       = op.bkg;
  assign op_run_o       = op.run;
  assign op_elem_o      = op.elem;
  assign op_rpos_o      = op.rpos;
  assign op_order_o     = op.order;
  assign op_step_o      = op.step;
  assign op_first_o     = op.first;
  assign op_adv_o       = op.adv;
  assign op_last_elem_o = op.last_elem;

  assign rload_value_o  = rload_value;
  assign sig_status_o   = sig_status;

  assign rc_mode_o      = run_cfg.mode;
  assign rc_alg_o       = run_cfg.alg;
  assign rc_repair_en_o = run_cfg.repair_en;
  assign rc_spare_en_o  = run_cfg.spare_en;
  assign rc_mem_en_o    = run_cfg.mem_en;
  assign rc_pause_len_o = run_cfg.pause_len;

endmodule
