// =============================================================================
// cm_fuse_top.sv : repair-fuse controller top level
// =============================================================================

`include "cm_assert.svh"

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
    // verilator lint_off SYNCASYNCNET
    // The pin clears the macro gate at once and is data to the reset
    // synchronizer, whose flops have no reset of their own
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic test_en_i,

    // APB4 register port
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    // Protection attributes carry no meaning for this block
    // verilator lint_off UNUSEDSIGNAL
    (* unused *)
    input  logic [       2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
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

  localparam int unsigned WORD_AW = BIT_AW - WORD_BIT_W;

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                               rst_n;
  logic                               macro_en;
  logic                               dist_req;
  logic                               supply_ok;

  // Register port
  logic                               regs_pready;
  logic                               regs_irq;
  cm_fuse_cmd_t                       cmd;
  cm_fuse_timing_t                    timing;
  logic                [         7:0] raw_word;
  logic                               raw_margin;
  cm_fuse_status_t                    status;
  cm_fuse_err_t                       err_set;
  cm_fuse_event_t                     events;
  logic                               win_req;
  logic                               win_write;
  logic                [MEM_ID_W-1:0] win_mem;
  cm_repair_t                         win_value;
  logic                               win_done;
  logic                               win_error;

  // Image
  logic                               sig_valid;
  logic                               sig_ready;
  logic                               cap_valid;
  logic                               cap_ready;
  logic                [MEM_ID_W-1:0] cap_mem;
  cm_sig_status_e                     cap_status;
  cm_repair_t                         cap_value;
  logic                               cap_busy;
  logic                               ev_unrepairable;
  logic                               ev_absent;
  logic                               img_rd_req;
  logic                [MEM_ID_W-1:0] img_rd_mem;
  logic                               img_rd_gnt;
  cm_fuse_entry_t                     img_entry;
  logic                               img_clear;
  logic                               img_pend_all;
  logic                               img_clean;
  logic                [NUM_MEMS-1:0] img_clean_mask;
  logic                               img_take;
  logic                [MEM_ID_W-1:0] img_take_mem;
  logic                [NUM_MEMS-1:0] valid;
  logic                [NUM_MEMS-1:0] dirty;
  logic                [NUM_MEMS-1:0] pending;

  // Distributor
  logic                               dist_rd_req;
  logic                [MEM_ID_W-1:0] dist_rd_mem;
  logic                               dist_rd_gnt;
  logic                               dist_held;
  logic                               rep_valid;
  logic                               rep_ready;

  // Encoder
  logic                               enc_len_start;
  logic                               enc_len_done;
  logic                [        11:0] enc_len;
  logic                [         5:0] enc_records;
  logic                [NUM_MEMS-1:0] enc_session;
  logic                               enc_img_req;
  logic                [MEM_ID_W-1:0] enc_img_mem;
  logic                               enc_img_gnt;
  logic                               enc_bits_start;
  logic                               enc_bit_valid;
  logic                               enc_bit_ready;
  logic                               enc_bit;
  logic                               enc_bit_last;

  // Decoder
  logic                               dec_start;
  logic                               dec_records;
  logic                [  BIT_AW-1:0] dec_pos;
  logic                [   LEN_W-1:0] dec_len;
  logic                               dec_done;
  logic                               dec_crc_ok;
  logic                               dec_format_err;
  logic                               dec_rd_valid;
  logic                               dec_rd_ready;
  logic                [ WORD_AW-1:0] dec_rd_word;
  logic                               dec_rd_done;
  logic                               dec_rec_valid;
  logic                [MEM_ID_W-1:0] dec_rec_mem;
  cm_repair_t                         dec_rec_value;

  // Macro sequencer
  logic                               mac_req_valid;
  logic                               mac_req_ready;
  cm_fuse_mac_op_e                    mac_req_op;
  logic                [ WORD_AW-1:0] mac_req_word;
  logic                [  WORD_W-1:0] mac_req_mask;
  logic                               mac_done;
  cm_fuse_mac_result_e                mac_result;
  logic                [  WORD_W-1:0] mac_rdata;
  logic                               mac_stop;
  logic                [    BIT_AW:0] mac_window_lo;
  logic                [    BIT_AW:0] mac_window_hi;
  logic                               mac_pgm_on;
  logic                               mac_ev_pulse;
  logic                               mac_ev_retry;

  // ===========================================================================
  // Reset and synchronizers
  // ===========================================================================
  cm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  cm_sync u_dist_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (dist_req_i),
      .q_o   (dist_req)
  );

  cm_sync u_supply_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (fuse_supply_ok_i),
      .q_o   (supply_ok)
  );

  // Handshakes and status are gated by the internal reset, which changes only
  // at a clock edge, so a neighbour never sees one fall between edges. The
  // units see the same gated valid and ready, so no side counts a transfer
  // alone.
  assign pready_o    = regs_pready && rst_n;
  assign irq_o       = regs_irq && rst_n;
  assign sig_valid   = sig_valid_i && rst_n;
  assign sig_ready_o = sig_ready && rst_n;
  assign rep_valid_o = rep_valid && rst_n;
  assign rep_ready   = rep_ready_i && rst_n;
  assign load_done_o = status.load_done && rst_n;
  assign load_ok_o   = status.load_ok && rst_n;

  // The macro is not clocked logic, so its strobe, pulse and program enable
  // fall with the pin itself. A flop that the pin clears keeps them low until
  // the internal reset releases, because at the end of a minimum pulse the
  // pin can rise before the internal reset has cleared the sequencer.
  logic macro_gate;

  cm_sync u_macro_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (macro_gate)
  );

  assign macro_en = rst_ni && macro_gate && rst_n;

  // ===========================================================================
  // Register port
  // ===========================================================================
  cm_fuse_regs #(
      .FUSE_TABLE       (FUSE_TABLE),
      .T_READ_RESET     (T_READ_RESET),
      .T_PULSE_RESET    (T_PULSE_RESET),
      .T_SETUP_RESET    (T_SETUP_RESET),
      .T_HOLD_RESET     (T_HOLD_RESET),
      .PULSE_LIMIT_RESET(PULSE_LIMIT_RESET)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rst_pin_ni  (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .prdata_o    (prdata_o),
      .pready_o    (regs_pready),
      .pslverr_o   (pslverr_o),
      .irq_o       (regs_irq),
      .cmd_o       (cmd),
      .timing_o    (timing),
      .raw_word_o  (raw_word),
      .raw_margin_o(raw_margin),
      .status_i    (status),
      .err_set_i   (err_set),
      .event_i     (events),
      .img_req_o   (win_req),
      .img_write_o (win_write),
      .img_mem_o   (win_mem),
      .img_value_o (win_value),
      .img_done_i  (win_done),
      .img_error_i (win_error),
      .img_entry_i (img_entry)
  );

  // ===========================================================================
  // Controller
  // ===========================================================================
  cm_fuse_ctrl #(
      .ARRAY_BITS(ARRAY_BITS)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_i            (cmd),
      .raw_word_i       (raw_word),
      .raw_margin_i     (raw_margin),
      .status_o         (status),
      .err_set_o        (err_set),
      .event_o          (events),
      .img_req_i        (win_req),
      .img_write_i      (win_write),
      .img_mem_i        (win_mem),
      .img_value_i      (win_value),
      .img_done_o       (win_done),
      .img_error_o      (win_error),
      .supply_ok_i      (supply_ok),
      .dist_req_i       (dist_req),
      .sig_valid_i      (sig_valid),
      .sig_ready_o      (sig_ready),
      .sig_mem_i        (sig_mem_i),
      .sig_status_i     (sig_status_i),
      .sig_repair_i     (sig_repair_i),
      .cap_valid_o      (cap_valid),
      .cap_ready_i      (cap_ready),
      .cap_mem_o        (cap_mem),
      .cap_status_o     (cap_status),
      .cap_value_o      (cap_value),
      .cap_busy_i       (cap_busy),
      .ev_unrepairable_i(ev_unrepairable),
      .ev_absent_i      (ev_absent),
      .rd_req_o         (img_rd_req),
      .rd_mem_o         (img_rd_mem),
      .rd_gnt_i         (img_rd_gnt),
      .clear_o          (img_clear),
      .pend_all_o       (img_pend_all),
      .clean_o          (img_clean),
      .take_o           (img_take),
      .valid_i          (valid),
      .dirty_i          (dirty),
      .pending_i        (pending),
      .dist_rd_req_i    (dist_rd_req),
      .dist_rd_mem_i    (dist_rd_mem),
      .dist_rd_gnt_o    (dist_rd_gnt),
      .dist_held_i      (dist_held),
      .enc_len_start_o  (enc_len_start),
      .enc_len_done_i   (enc_len_done),
      .enc_len_i        (enc_len),
      .enc_records_i    (enc_records),
      .enc_session_i    (enc_session),
      .enc_img_req_i    (enc_img_req),
      .enc_img_mem_i    (enc_img_mem),
      .enc_img_gnt_o    (enc_img_gnt),
      .enc_bits_start_o (enc_bits_start),
      .enc_bit_valid_i  (enc_bit_valid),
      .enc_bit_ready_o  (enc_bit_ready),
      .enc_bit_i        (enc_bit),
      .enc_bit_last_i   (enc_bit_last),
      .dec_start_o      (dec_start),
      .dec_records_o    (dec_records),
      .dec_len_o        (dec_len),
      .dec_done_i       (dec_done),
      .dec_crc_ok_i     (dec_crc_ok),
      .dec_format_err_i (dec_format_err),
      .dec_rd_valid_i   (dec_rd_valid),
      .dec_rd_word_i    (dec_rd_word),
      .dec_rd_done_o    (dec_rd_done),
      .dec_rec_valid_i  (dec_rec_valid),
      .mac_req_valid_o  (mac_req_valid),
      .mac_req_ready_i  (mac_req_ready),
      .mac_req_op_o     (mac_req_op),
      .mac_req_word_o   (mac_req_word),
      .mac_req_mask_o   (mac_req_mask),
      .mac_done_i       (mac_done),
      .mac_result_i     (mac_result),
      .mac_rdata_i      (mac_rdata),
      .mac_stop_o       (mac_stop),
      .mac_window_hi_o  (mac_window_hi),
      .mac_pgm_on_i     (mac_pgm_on),
      .mac_ev_pulse_i   (mac_ev_pulse),
      .mac_ev_retry_i   (mac_ev_retry)
  );

  // Nets that pass the controller by. The pulse window and the decoder
  // start at the append pointer.
  assign img_clean_mask = enc_session;
  assign img_take_mem   = dist_rd_mem;
  assign dec_rd_ready   = mac_req_ready;
  assign dec_pos        = status.append_ptr[BIT_AW-1:0];
  assign mac_window_lo  = status.append_ptr[BIT_AW:0];

  // ===========================================================================
  // Image
  // ===========================================================================
  cm_fuse_image #(
      .FUSE_TABLE(FUSE_TABLE)
  ) u_image (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .test_en_i        (test_en_i),
      .cap_valid_i      (cap_valid),
      .cap_ready_o      (cap_ready),
      .cap_mem_i        (cap_mem),
      .cap_status_i     (cap_status),
      .cap_value_i      (cap_value),
      .cap_busy_o       (cap_busy),
      .ev_unrepairable_o(ev_unrepairable),
      .ev_absent_o      (ev_absent),
      .rd_req_i         (img_rd_req),
      .rd_mem_i         (img_rd_mem),
      .rd_gnt_o         (img_rd_gnt),
      .rd_entry_o       (img_entry),
      .rec_valid_i      (dec_rec_valid),
      .rec_mem_i        (dec_rec_mem),
      .rec_value_i      (dec_rec_value),
      .clear_i          (img_clear),
      .pend_all_i       (img_pend_all),
      .clean_i          (img_clean),
      .clean_mask_i     (img_clean_mask),
      .take_i           (img_take),
      .take_mem_i       (img_take_mem),
      .valid_o          (valid),
      .dirty_o          (dirty),
      .pending_o        (pending)
  );

  // ===========================================================================
  // Session encoder and decoder
  // ===========================================================================
  cm_fuse_enc #(
      .FUSE_TABLE(FUSE_TABLE)
  ) u_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .test_en_i   (test_en_i),
      .dirty_i     (dirty),
      .len_start_i (enc_len_start),
      .len_done_o  (enc_len_done),
      .len_o       (enc_len),
      .records_o   (enc_records),
      .session_o   (enc_session),
      .img_req_o   (enc_img_req),
      .img_mem_o   (enc_img_mem),
      .img_gnt_i   (enc_img_gnt),
      .img_value_i (img_entry.value),
      .bits_start_i(enc_bits_start),
      .bit_valid_o (enc_bit_valid),
      .bit_ready_i (enc_bit_ready),
      .bit_o       (enc_bit),
      .bit_last_o  (enc_bit_last)
  );

  cm_fuse_dec #(
      .FUSE_TABLE(FUSE_TABLE),
      .ARRAY_BITS(ARRAY_BITS)
  ) u_dec (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .test_en_i   (test_en_i),
      .start_i     (dec_start),
      .records_i   (dec_records),
      .pos_i       (dec_pos),
      .len_i       (dec_len),
      .done_o      (dec_done),
      .crc_ok_o    (dec_crc_ok),
      .format_err_o(dec_format_err),
      .rd_valid_o  (dec_rd_valid),
      .rd_ready_i  (dec_rd_ready),
      .rd_word_o   (dec_rd_word),
      .rd_done_i   (dec_rd_done),
      .rd_data_i   (mac_rdata),
      .rec_valid_o (dec_rec_valid),
      .rec_mem_o   (dec_rec_mem),
      .rec_value_o (dec_rec_value)
  );

  // ===========================================================================
  // Distributor
  // ===========================================================================
  cm_fuse_dist u_dist (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pending_i   (pending),
      .rd_req_o    (dist_rd_req),
      .rd_mem_o    (dist_rd_mem),
      .rd_gnt_i    (dist_rd_gnt),
      .rd_value_i  (img_entry.value),
      .held_o      (dist_held),
      .rep_valid_o (rep_valid),
      .rep_ready_i (rep_ready),
      .rep_mem_o   (rep_mem_o),
      .rep_repair_o(rep_repair_o)
  );

  // ===========================================================================
  // Macro sequencer
  // ===========================================================================
  cm_fuse_mac #(
      .ARRAY_BITS(ARRAY_BITS)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rst_pin_ni   (macro_en),
      .timing_i     (timing),
      .supply_ok_i  (supply_ok),
      .req_valid_i  (mac_req_valid),
      .req_ready_o  (mac_req_ready),
      .req_op_i     (mac_req_op),
      .req_word_i   (mac_req_word),
      .req_mask_i   (mac_req_mask),
      .done_o       (mac_done),
      .result_o     (mac_result),
      .rdata_o      (mac_rdata),
      .stop_i       (mac_stop),
      .window_lo_i  (mac_window_lo),
      .window_hi_i  (mac_window_hi),
      .pgm_on_o     (mac_pgm_on),
      .ev_pulse_o   (mac_ev_pulse),
      .ev_retry_o   (mac_ev_retry),
      .fuse_addr_o  (fuse_addr_o),
      .fuse_read_o  (fuse_read_o),
      .fuse_margin_o(fuse_margin_o),
      .fuse_pgm_en_o(fuse_pgm_en_o),
      .fuse_pulse_o (fuse_pulse_o),
      .fuse_rdata_i (fuse_rdata_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The reset gates are checked in reset as well, so these are never disabled
`ifndef SYNTHESIS
  logic ports_active;
  logic macro_active;

  assign ports_active = pready_o || sig_ready_o || rep_valid_o || load_done_o || load_ok_o || irq_o;
  assign macro_active = fuse_read_o || fuse_pulse_o || fuse_pgm_en_o;
`endif

  `CM_ASSERT(a_quiet_in_reset, !rst_n |-> !ports_active, clk_i, 1'b1)
  `CM_ASSERT(a_macro_quiet_in_reset, !macro_en |-> !macro_active, clk_i, 1'b1)
  `CM_ASSERT_HANDSHAKE(a_rep_output, rep_valid_o, rep_ready_i, {rep_mem_o, rep_repair_o}, clk_i,
                       rst_n)
  `CM_ASSERT(a_apb_ready_in_access, pready_o |-> psel_i && penable_i, clk_i, rst_n && rst_ni)
  `CM_ASSERT(a_sig_refused, status.seq inside {SEQ_LOAD, SEQ_PROGRAM} |-> !sig_ready_o, clk_i,
             rst_n)
  `CM_ASSERT(a_load_outputs, load_done_o || load_ok_o |-> status.seq != SEQ_LOAD, clk_i, rst_n)

endmodule
