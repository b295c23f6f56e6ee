// =============================================================================
// cm_fuse_ctrl.sv : fuse controller, port arbitration and status
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_ctrl
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS = FUSE_BITS,
    localparam int unsigned BIT_AW     = unsigned'($clog2(ARRAY_BITS)),
    localparam int unsigned WORD_AW    = BIT_AW - WORD_BIT_W
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Register port
    input  cm_fuse_cmd_t          cmd_i,
    input  logic            [7:0] raw_word_i,
    input  logic                  raw_margin_i,
    output cm_fuse_status_t       status_o,
    output cm_fuse_err_t          err_set_o,
    output cm_fuse_event_t        event_o,

    // Register port's image window
    input  logic                      img_req_i,
    input  logic                      img_write_i,
    input  logic       [MEM_ID_W-1:0] img_mem_i,
    input  cm_repair_t                img_value_i,
    output logic                      img_done_o,
    output logic                      img_error_o,

    // Synchronized pins
    input logic supply_ok_i,
    input logic dist_req_i,

    // Signature input
    input  logic                          sig_valid_i,
    output logic                          sig_ready_o,
    input  logic           [MEM_ID_W-1:0] sig_mem_i,
    input  cm_sig_status_e                sig_status_i,
    input  cm_repair_t                    sig_repair_i,

    // Image capture
    output logic                          cap_valid_o,
    input  logic                          cap_ready_i,
    output logic           [MEM_ID_W-1:0] cap_mem_o,
    output cm_sig_status_e                cap_status_o,
    output cm_repair_t                    cap_value_o,
    input  logic                          cap_busy_i,
    input  logic                          ev_unrepairable_i,
    input  logic                          ev_absent_i,

    // Image read port
    output logic                rd_req_o,
    output logic [MEM_ID_W-1:0] rd_mem_o,
    input  logic                rd_gnt_i,

    // Image flags
    output logic                clear_o,
    output logic                pend_all_o,
    output logic                clean_o,
    output logic                take_o,
    input  logic [NUM_MEMS-1:0] valid_i,
    input  logic [NUM_MEMS-1:0] dirty_i,
    input  logic [NUM_MEMS-1:0] pending_i,

    // Distributor
    input  logic                dist_rd_req_i,
    input  logic [MEM_ID_W-1:0] dist_rd_mem_i,
    output logic                dist_rd_gnt_o,
    input  logic                dist_held_i,

    // Encoder
    output logic                enc_len_start_o,
    input  logic                enc_len_done_i,
    input  logic [        11:0] enc_len_i,
    input  logic [         5:0] enc_records_i,
    input  logic [NUM_MEMS-1:0] enc_session_i,
    input  logic                enc_img_req_i,
    input  logic [MEM_ID_W-1:0] enc_img_mem_i,
    output logic                enc_img_gnt_o,
    output logic                enc_bits_start_o,
    input  logic                enc_bit_valid_i,
    output logic                enc_bit_ready_o,
    input  logic                enc_bit_i,
    input  logic                enc_bit_last_i,

    // Decoder
    output logic               dec_start_o,
    output logic               dec_records_o,
    output logic [  LEN_W-1:0] dec_len_o,
    input  logic               dec_done_i,
    input  logic               dec_crc_ok_i,
    input  logic               dec_format_err_i,
    input  logic               dec_rd_valid_i,
    input  logic [WORD_AW-1:0] dec_rd_word_i,
    output logic               dec_rd_done_o,
    input  logic               dec_rec_valid_i,

    // Macro sequencer
    output logic                              mac_req_valid_o,
    input  logic                              mac_req_ready_i,
    output cm_fuse_mac_op_e                   mac_req_op_o,
    output logic                [WORD_AW-1:0] mac_req_word_o,
    output logic                [ WORD_W-1:0] mac_req_mask_o,
    input  logic                              mac_done_i,
    input  cm_fuse_mac_result_e               mac_result_i,
    input  logic                [ WORD_W-1:0] mac_rdata_i,
    output logic                              mac_stop_o,
    output logic                [   BIT_AW:0] mac_window_hi_o,
    input  logic                              mac_pgm_on_i,
    input  logic                              mac_ev_pulse_i,
    input  logic                              mac_ev_retry_i
);

  // ===========================================================================
  // Sequencer and word jobs
  // ===========================================================================
  logic                              job_start;
  cm_fuse_job_e                      job;
  cm_fuse_mac_op_e                   job_op;
  logic                [WORD_AW-1:0] job_word;
  logic                [   BIT_AW:0] range_end;
  logic                [   BIT_AW:0] ptr;
  logic                              ptr_load;
  logic                [   BIT_AW:0] ptr_next;
  logic                              end_load;
  logic                [   BIT_AW:0] end_next;
  logic                [  LEN_W-1:0] job_length;
  logic                              job_void;
  logic                              abort;
  logic                              job_done;
  cm_fuse_mac_result_e               job_result;
  logic                              found;
  logic                [   BIT_AW:0] reach;
  cm_fuse_header_t                   header;
  logic                              body;
  logic                              word_bit_ready;
  logic                              word_req_valid;
  cm_fuse_mac_op_e                   word_req_op;
  logic                [WORD_AW-1:0] word_req_word;
  logic                [ WORD_W-1:0] word_req_mask;
  logic                              word_done;
  logic                              pending_any;
  logic                              enc_busy_q;
  cm_fuse_seq_e                      seq;
  cm_fuse_pgm_result_e               outcome;
  logic                              stray;
  logic                              lock_q;
  logic                              closed_q;
  cm_fuse_err_t                      seq_err;
  cm_fuse_event_t                    seq_event;

  cm_fuse_ctrl_seq #(
      .ARRAY_BITS(ARRAY_BITS)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_i           (cmd_i),
      .raw_word_i      (raw_word_i),
      .raw_margin_i    (raw_margin_i),
      .seq_o           (seq),
      .outcome_o       (outcome),
      .stray_o         (stray),
      .lock_i          (lock_q),
      .closed_i        (closed_q),
      .err_o           (seq_err),
      .event_o         (seq_event),
      .supply_ok_i     (supply_ok_i),
      .cap_busy_i      (cap_busy_i),
      .clear_o         (clear_o),
      .dist_req_i      (dist_req_i),
      .pend_all_o      (pend_all_o),
      .clean_o         (clean_o),
      .len_start_o     (enc_len_start_o),
      .len_done_i      (enc_len_done_i),
      .len_i           (enc_len_i),
      .records_i       (enc_records_i),
      .bits_start_o    (enc_bits_start_o),
      .enc_busy_i      (enc_busy_q),
      .dec_start_o     (dec_start_o),
      .dec_records_o   (dec_records_o),
      .dec_len_o       (dec_len_o),
      .dec_done_i      (dec_done_i),
      .dec_crc_ok_i    (dec_crc_ok_i),
      .dec_format_err_i(dec_format_err_i),
      .job_start_o     (job_start),
      .job_o           (job),
      .job_op_o        (job_op),
      .job_word_o      (job_word),
      .job_length_o    (job_length),
      .job_void_o      (job_void),
      .abort_o         (abort),
      .job_done_i      (job_done),
      .job_result_i    (job_result),
      .found_i         (found),
      .reach_i         (reach),
      .header_i        (header),
      .ptr_i           (ptr),
      .ptr_load_o      (ptr_load),
      .ptr_next_o      (ptr_next),
      .end_i           (range_end),
      .end_load_o      (end_load),
      .end_next_o      (end_next)
  );

  // P and the end, behind clock gates that also open in reset, since a reset
  // that is low from time zero reaches a gated flop only at a clock edge
  cm_gated_reg #(
      .WIDTH(BIT_AW + 1)
  ) u_ptr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (ptr_load || !rst_ni),
      .d_i   (ptr_next),
      .q_o   (ptr)
  );

  cm_gated_reg #(
      .WIDTH(BIT_AW + 1)
  ) u_end (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (end_load || !rst_ni),
      .d_i   (end_next),
      .q_o   (range_end)
  );

  cm_fuse_ctrl_word #(
      .ARRAY_BITS(ARRAY_BITS)
  ) u_word (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (job_start),
      .job_i          (job),
      .op_i           (job_op),
      .word_i         (job_word),
      .end_i          (range_end),
      .offset_i       (ptr[WORD_BIT_W-1:0]),
      .length_i       (job_length),
      .void_i         (job_void),
      .abort_i        (abort),
      .done_o         (job_done),
      .result_o       (job_result),
      .found_o        (found),
      .reach_o        (reach),
      .header_o       (header),
      .body_o         (body),
      .enc_bit_valid_i(enc_bit_valid_i),
      .enc_bit_ready_o(word_bit_ready),
      .enc_bit_i      (enc_bit_i),
      .enc_bit_last_i (enc_bit_last_i),
      .mac_req_valid_o(word_req_valid),
      .mac_req_ready_i(mac_req_ready_i),
      .mac_req_op_o   (word_req_op),
      .mac_req_word_o (word_req_word),
      .mac_req_mask_o (word_req_mask),
      .mac_done_i     (word_done),
      .mac_result_i   (mac_result_i),
      .mac_rdata_i    (mac_rdata_i),
      .mac_stop_o     (mac_stop_o)
  );

  assign mac_window_hi_o = range_end;

  // ===========================================================================
  // Macro sequencer requests
  // ===========================================================================
  // The decoder's reads and the word jobs never overlap in time; a done
  // belongs to whichever of them has an operation out. A read ignores its
  // mask, so the decoder's reads carry the idle word jobs' one.
  logic dec_busy_q;

  assign mac_req_valid_o = word_req_valid || dec_rd_valid_i;
  assign mac_req_op_o    = dec_rd_valid_i ? MAC_READ : word_req_op;
  assign mac_req_word_o  = dec_rd_valid_i ? dec_rd_word_i : word_req_word;
  assign mac_req_mask_o  = word_req_mask;
  assign dec_rd_done_o   = mac_done_i && dec_busy_q;
  assign word_done       = mac_done_i && !dec_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_busy_q <= 1'b0;
    end else begin
      dec_busy_q <= (dec_rd_valid_i && mac_req_ready_i) || (dec_busy_q && !mac_done_i);
    end
  end

  // ===========================================================================
  // Encoder bits
  // ===========================================================================
  // Bits of a bit pass cut short by an abort or failure are taken and dropped
  logic enc_bit_take;

  assign enc_bit_take    = enc_bit_valid_i && enc_bit_ready_o;
  assign enc_bit_ready_o = word_bit_ready || (enc_busy_q && !body);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_busy_q <= 1'b0;
    end else begin
      enc_busy_q <= enc_bits_start_o || (enc_busy_q && !(enc_bit_take && enc_bit_last_i));
    end
  end

  // ===========================================================================
  // Capture join
  // ===========================================================================
  // Captures are offered only while the image can take one, so a refusal
  // never withdraws an offer. A sequence begins with the command pulse, one
  // cycle before SEQ shows it. The signature goes first; a register write
  // that waited behind one signature goes before the next.
  //
  // A window read that waited holds the join for one cycle in which a
  // capture could be taken. The next cycle then has neither a compare nor a
  // capture write on the image, so the read is granted in it even for the
  // entry that was being written.
  logic capture_on;
  logic write_req;
  logic write_pick;
  logic write_taken;
  logic write_refused;
  logic sig_taken;
  logic write_turn_q;
  logic read_turn_q;
  logic read_hold;
  logic read_held_q;

  assign capture_on    = (seq == SEQ_IDLE || seq == SEQ_RAW) && !cmd_i.load_start
                      && !cmd_i.program_start;
  assign write_req = img_req_i && img_write_i;
  assign write_refused = write_req && !capture_on;
  assign write_pick = write_req && capture_on && (!sig_valid_i || write_turn_q);
  assign read_hold = read_turn_q && !read_held_q;

  assign cap_valid_o = capture_on && cap_ready_i && !read_hold && (sig_valid_i || write_req);
  assign cap_mem_o = write_pick ? img_mem_i : sig_mem_i;
  assign cap_status_o = write_pick ? SIG_REPAIRED : sig_status_i;
  assign cap_value_o = write_pick ? img_value_i : sig_repair_i;
  assign sig_ready_o = capture_on && cap_ready_i && !read_hold && !write_pick;
  assign sig_taken = sig_valid_i && sig_ready_o;
  assign write_taken = write_pick && cap_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
    end else begin
      write_turn_q <= write_req && !write_taken && (write_turn_q || sig_taken);
    end
  end

  // ===========================================================================
  // Image read port
  // ===========================================================================
  // The distributor goes first, then the register window, then the encoder,
  // except that the window goes first in the cycle after its hold, where
  // nothing else can block it. A distribute request keeps the distributor
  // off the port for its cycle, so an entry is never taken in the cycle that
  // marks it pending again. It takes nothing during a load's read passes,
  // whose clear discards a capture that completed at the load's start.
  logic dist_want;
  logic dist_pick;
  logic read_req;
  logic read_done;

  assign dist_want     = dist_rd_req_i && !pend_all_o && seq != SEQ_LOAD && !cmd_i.load_start;
  assign read_req      = img_req_i && !img_write_i;
  assign dist_pick     = dist_want && !(read_req && read_held_q);
  assign rd_req_o      = dist_want || read_req || enc_img_req_i;
  assign rd_mem_o      = dist_pick ? dist_rd_mem_i : read_req ? img_mem_i : enc_img_mem_i;
  assign dist_rd_gnt_o = rd_gnt_i && dist_pick;
  assign enc_img_gnt_o = rd_gnt_i && !dist_want && !read_req && enc_img_req_i;
  assign read_done     = rd_gnt_i && !dist_pick && read_req;
  assign take_o        = dist_rd_gnt_o;

  assign img_done_o    = read_done || write_taken || write_refused;
  assign img_error_o   = write_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
      read_held_q <= 1'b0;
    end else begin
      read_turn_q <= read_req && !read_done;
      read_held_q <= read_hold && cap_ready_i;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  // Load results follow the error causes since the load's start: CRC or
  // FORMAT clear LOAD_OK, FORMAT sets the lock and CLOSED closes the array.
  // LOAD_DONE stays set from the first quiet cycle after the read passes.
  logic                             passes_done_q;
  logic                             load_done_q;
  logic                             load_ok_q;
  logic                             stray_q;
  logic                             discarded_q;
  cm_fuse_pgm_result_e              result_q;
  logic                [ LEN_W-1:0] last_len_q;
  logic                             raw_valid_q;
  logic                [WORD_W-1:0] raw_data_q;
  logic                [      11:0] append;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_done_q <= 1'b0;
      load_done_q   <= 1'b0;
      load_ok_q     <= 1'b0;
      stray_q       <= 1'b0;
      discarded_q   <= 1'b0;
      lock_q        <= 1'b0;
      closed_q      <= 1'b0;
    end else if (seq_event.load_start) begin
      passes_done_q <= 1'b0;
      load_done_q   <= 1'b0;
      load_ok_q     <= 1'b1;
      stray_q       <= 1'b0;
      discarded_q   <= dirty_i != '0;
      lock_q        <= 1'b0;
      closed_q      <= 1'b0;
    end else begin
      passes_done_q <= (passes_done_q && !cmd_i.load_start) || seq_event.load_end;
      load_done_q   <= !cmd_i.load_start && (load_done_q || (passes_done_q && !pending_any));
      load_ok_q     <= load_ok_q && !seq_err[ERR_CRC] && !seq_err[ERR_FORMAT];
      stray_q       <= stray_q || stray;
      lock_q        <= lock_q || seq_err[ERR_FORMAT];
      closed_q      <= closed_q || seq_err[ERR_CLOSED];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= (raw_valid_q && !cmd_i.raw_start) || seq_event.raw_end;
    end
  end

  // Results of the last program and raw read, behind clock gates that also
  // open in reset
  logic                                   last_len_load;
  logic [$bits(cm_fuse_pgm_result_e)-1:0] result_bits;

  assign last_len_load = seq_event.program_end && outcome == PGM_OK;
  assign result_q      = cm_fuse_pgm_result_e'(result_bits);

  cm_gated_reg #(
      .WIDTH      ($bits(cm_fuse_pgm_result_e)),
      .RESET_VALUE(PGM_NONE)
  ) u_result (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (seq_event.program_end || !rst_ni),
      .d_i   (outcome),
      .q_o   (result_bits)
  );

  cm_gated_reg #(
      .WIDTH(LEN_W)
  ) u_last_len (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (last_len_load || !rst_ni),
      .d_i   (enc_len_i[LEN_W-1:0]),
      .q_o   (last_len_q)
  );

  cm_gated_reg #(
      .WIDTH(WORD_W)
  ) u_raw_data (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (seq_event.raw_end || !rst_ni),
      .d_i   (mac_rdata_i),
      .q_o   (raw_data_q)
  );

  always_comb begin
    append           = '0;
    append[BIT_AW:0] = ptr;
  end

  assign pending_any = pending_i != '0 || dist_held_i;

  assign status_o = '{
          raw_data: raw_data_q,
          raw_valid: raw_valid_q,
          last_len: last_len_q,
          append_ptr: append,
          pgm_result: result_q,
          format_lock: lock_q,
          closed: closed_q,
          discarded: discarded_q,
          stray_end: stray_q,
          pending: pending_any,
          load_ok: passes_done_q && load_ok_q && !cmd_i.load_start,
          load_done: load_done_q && !cmd_i.load_start,
          seq: seq
      };

  // ===========================================================================
  // Errors and events
  // ===========================================================================
  always_comb begin
    err_set_o                   = seq_err;
    err_set_o[ERR_UNREPAIRABLE] = ev_unrepairable_i;
    err_set_o[ERR_ABSENT]       = ev_absent_i;

    event_o                     = seq_event;
    event_o.pulse               = mac_ev_pulse_i;
    event_o.retry               = mac_ev_retry_i;
    event_o.unrepairable        = ev_unrepairable_i;
    if (dec_rec_valid_i) begin
      event_o.records = 6'd1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Macro sequencer and decoder
  `CM_ASSERT(a_one_requester, !(word_req_valid && dec_rd_valid_i), clk_i, rst_ni)
  `CM_ASSERT(a_dec_done_drained, dec_done_i |-> !dec_busy_q, clk_i, rst_ni)
  `CM_ASSERT(a_dec_reads_alone, dec_busy_q |-> !word_req_valid, clk_i, rst_ni)
  `CM_ASSERT(a_enc_bit_in_pass, enc_bit_valid_i |-> enc_busy_q, clk_i, rst_ni)
  `CM_ASSERT(a_session_valid, enc_len_done_i |-> (enc_session_i & ~valid_i) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_enable_in_program, mac_pgm_on_i |-> seq == SEQ_PROGRAM, clk_i, rst_ni)

  // A pulse decided in a cycle of the body with ABORT in force is never given
  `CM_ASSERT(a_abort_stops_pulses, $past(abort && body) |-> !mac_ev_pulse_i, clk_i, rst_ni)

  // Capture refused during the read passes and program
  `CM_ASSERT(a_no_capture_in_seq,
             seq inside {SEQ_LOAD, SEQ_PROGRAM} |-> !cap_valid_o && !sig_ready_o, clk_i, rst_ni)
  `CM_ASSERT(a_clear_settled, clear_o |-> !cap_busy_i && !cap_valid_o, clk_i, rst_ni)
  `CM_ASSERT(a_done_requested, img_done_o |-> img_req_i, clk_i, rst_ni)
  `CM_ASSERT(a_record_in_load, dec_rec_valid_i |-> seq == SEQ_LOAD, clk_i, rst_ni)
  `CM_ASSERT(a_load_errors_in_load, seq_err[ERR_CRC] |-> seq == SEQ_LOAD, clk_i, rst_ni)
  `CM_ASSERT(a_outputs_after_passes, status_o.load_done || status_o.load_ok |-> seq != SEQ_LOAD,
             clk_i, rst_ni)

  // Image read port
  `CM_ASSERT(a_grants_one, $onehot0({dist_rd_gnt_o, enc_img_gnt_o, img_done_o && read_req}), clk_i,
             rst_ni)
  `CM_ASSERT(a_grant_requested, rd_gnt_i |-> rd_req_o, clk_i, rst_ni)
  `CM_ASSERT(a_held_port_free, read_held_q |-> !cap_busy_i, clk_i, rst_ni)
  `CM_ASSERT(a_read_after_hold, read_held_q && read_req |-> read_done, clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_mac_valid_known, mac_req_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_cap_valid_known, cap_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_sig_ready_known, sig_ready_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_read_req_known, rd_req_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_flags_known, {clear_o, pend_all_o, clean_o, take_o}, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_done_known, img_done_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)

  `CM_COVER(c_write_after_signature, write_taken && write_turn_q, clk_i, rst_ni)
  `CM_COVER(c_write_refused, write_refused, clk_i, rst_ni)
  `CM_COVER(c_distribute_meets_take, dist_rd_req_i && pend_all_o, clk_i, rst_ni)
  `CM_COVER(c_read_before_dist, read_done && dist_want, clk_i, rst_ni)
  `CM_COVER(c_read_holds_signature, read_hold && cap_ready_i && capture_on && sig_valid_i, clk_i,
            rst_ni)
  `CM_COVER(c_drain, enc_bit_take && !body, clk_i, rst_ni)

endmodule
