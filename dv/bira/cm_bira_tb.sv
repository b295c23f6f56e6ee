// =============================================================================
// cm_bira_tb.sv : analyzer and repair unit with flat ports
// =============================================================================

module cm_bira_tb
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Memory
    input logic                mem_start_i,
    input logic [MEM_ID_W-1:0] mem_id_i,
    input logic [         3:0] cfg_addr_bits_i,
    input logic [         1:0] cfg_col_bits_i,
    input logic [ WIDTH_W-1:0] cfg_width_i,
    input logic [         1:0] cfg_latency_i,
    input logic [         1:0] cfg_stages_i,
    input logic                cfg_row_swap_i,
    input logic [   ROW_W-1:0] cfg_row_xor_i,
    input logic [   COL_W-1:0] cfg_col_xor_i,

    // Fail summaries
    input  logic                  fsum_valid_i,
    input  logic [           1:0] fsum_run_i,
    input  logic                  fsum_spare_row_i,
    input  logic                  fsum_spare_idx_i,
    input  logic [     ROW_W-1:0] fsum_prow_i,
    input  logic [           1:0] fsum_count_i,
    input  logic [    PCOL_W-1:0] fsum_pos0_i,
    input  logic [    PCOL_W-1:0] fsum_pos1_i,
    input  logic [INFLIGHT_W-1:0] inflight_i,
    output logic                  credit_o,

    // Analysis
    input  logic             analyze_i,
    output logic             done_o,
    output logic             busy_o,
    output logic             res_repairable_o,
    output logic             res_needs_repair_o,
    output logic [      3:0] res_bad_spares_o,
    output logic [      1:0] res_row_used_o,
    output logic [ROW_W-1:0] res_row0_o,
    output logic [ROW_W-1:0] res_row1_o,
    output logic [      1:0] res_io_used_o,
    output logic [ IO_W-1:0] res_io0_o,
    output logic [ IO_W-1:0] res_io1_o,

    // Repair value and signature
    output logic [REPAIR_W-1:0] repair_o,
    input  logic                offer_i,
    input  logic [         1:0] status_i,
    output logic                sig_valid_o,
    input  logic                sig_ready_i,
    output logic [        54:0] sig_o,
    output logic                offer_done_o,
    input  logic                abort_i,
    output logic [        54:0] last_sig_o,
    output logic [         3:0] spare_health_o
);

  cm_mem_cfg_t     mem_cfg;
  cm_fsum_t        fsum;
  cm_bira_result_t result;
  cm_repair_t      repair;
  cm_signature_t   sig;
  cm_signature_t   last_sig;

  // ===========================================================================
  // Inputs
  // ===========================================================================
  assign mem_cfg = '{
          present: 1'b1,
          addr_bits: cfg_addr_bits_i,
          col_bits: cfg_col_bits_i,
          width: cfg_width_i,
          latency: cfg_latency_i,
          stages: cfg_stages_i,
          row_swap: cfg_row_swap_i,
          row_xor: cfg_row_xor_i,
          col_xor: cfg_col_xor_i
      };

  assign fsum = '{
          valid: fsum_valid_i,
          run: cm_run_e'(fsum_run_i),
          spare_row: fsum_spare_row_i,
          spare_idx: fsum_spare_idx_i,
          prow: fsum_prow_i,
          count: fsum_count_i,
          pos0: fsum_pos0_i,
          pos1: fsum_pos1_i
      };

  // ===========================================================================
  // Units
  // ===========================================================================
  cm_mbist_bira u_bira (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mem_start_i(mem_start_i),
      .mem_cfg_i  (mem_cfg),
      .fsum_i     (fsum),
      .inflight_i (inflight_i),
      .credit_o   (credit_o),
      .analyze_i  (analyze_i),
      .done_o     (done_o),
      .result_o   (result),
      .busy_o     (busy_o)
  );

  // Each map is a run of its own, so the spare health is never cleared by a
  // start here and follows the analysis results
  cm_mbist_rep u_rep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (1'b0),
      .mem_id_i      (mem_id_i),
      .mem_cfg_i     (mem_cfg),
      .result_i      (result),
      .repair_o      (repair),
      .offer_i       (offer_i),
      .status_i      (cm_result_e'(status_i)),
      .sig_valid_o   (sig_valid_o),
      .sig_ready_i   (sig_ready_i),
      .sig_o         (sig),
      .offer_done_o  (offer_done_o),
      .abort_i       (abort_i),
      .last_sig_o    (last_sig),
      .spare_health_o(spare_health_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign res_repairable_o   = result.repairable;
  assign res_needs_repair_o = result.needs_repair;
  assign res_bad_spares_o   = result.bad_spares;
  assign res_row_used_o     = result.row_used;
  assign res_row0_o         = result.row[0];
  assign res_row1_o         = result.row[1];
  assign res_io_used_o      = result.io_used;
  assign res_io0_o          = result.io[0];
  assign res_io1_o          = result.io[1];
  assign repair_o           = repair;
  assign sig_o              = sig;
  assign last_sig_o         = last_sig;

endmodule
