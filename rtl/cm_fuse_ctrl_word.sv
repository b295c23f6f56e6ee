// =============================================================================
// cm_fuse_ctrl_word.sv : word reads and word programming of the sequences
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_ctrl_word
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

    // Job from the sequencer, done one cycle after its last operation. The
    // offset is P's bit position in its word, the end that of the range.
    input  logic                                 start_i,
    input  cm_fuse_job_e                         job_i,
    input  cm_fuse_mac_op_e                      op_i,
    input  logic                [   WORD_AW-1:0] word_i,
    input  logic                [      BIT_AW:0] end_i,
    input  logic                [WORD_BIT_W-1:0] offset_i,
    input  logic                [     LEN_W-1:0] length_i,
    input  logic                                 void_i,
    input  logic                                 abort_i,
    output logic                                 done_o,
    output cm_fuse_mac_result_e                  result_o,
    output logic                                 found_o,
    output logic                [      BIT_AW:0] reach_o,
    output cm_fuse_header_t                      header_o,
    output logic                                 body_o,

    // Encoder bits of a body
    input  logic enc_bit_valid_i,
    output logic enc_bit_ready_o,
    input  logic enc_bit_i,
    input  logic enc_bit_last_i,

    // Macro sequencer
    output logic                              mac_req_valid_o,
    input  logic                              mac_req_ready_i,
    output cm_fuse_mac_op_e                   mac_req_op_o,
    output logic                [WORD_AW-1:0] mac_req_word_o,
    output logic                [ WORD_W-1:0] mac_req_mask_o,
    input  logic                              mac_done_i,
    input  cm_fuse_mac_result_e               mac_result_i,
    input  logic                [ WORD_W-1:0] mac_rdata_i,
    output logic                              mac_stop_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PTR_W = BIT_AW + 1;
  localparam int unsigned WINDOW_W = HEADER_W + WORD_W;
  localparam int unsigned JOB_PARAM_W = $bits(cm_fuse_job_e) + $bits(cm_fuse_mac_op_e);

  // ===========================================================================
  // Job registers
  // ===========================================================================
  // The window holds the first three words of a scan, shifted down by P's
  // bit position one bit per cycle after the last read, so the header at P
  // ends at its bottom. No header reaches the top bit of the third word,
  // which stays zero. A header job starts with its bits seven places up,
  // shifts them down the same way to P's position and then programs them
  // word by word. A body job gathers its current word at the bottom.
  logic                                  busy_q;
  logic                                  busy_d;
  cm_fuse_job_e                          job_q;
  cm_fuse_mac_op_e                       op_q;
  logic                [JOB_PARAM_W-1:0] job_param_q;
  logic                [    WORD_AW-1:0] word_q;
  logic                [    WORD_AW-1:0] word_d;
  logic                                  first_q;
  logic                                  first_d;
  logic                [            1:0] count_q;
  logic                [            1:0] count_d;
  logic                                  found_q;
  logic                                  found_d;
  logic                [      PTR_W-1:0] reach_q;
  logic                                  reach_load;
  logic                [   WINDOW_W-1:0] window_q;
  logic                [   WINDOW_W-1:0] window_d;
  logic                [ WORD_BIT_W-1:0] bit_q;
  logic                [ WORD_BIT_W-1:0] bit_d;
  logic                                  full_q;
  logic                                  full_d;
  logic                                  align_q;
  logic                                  align_d;
  logic                                  last_q;
  logic                                  last_d;
  logic                                  op_busy_q;
  logic                                  req_hold_q;
  logic                                  done_q;
  logic                                  done_d;
  cm_fuse_mac_result_e                   result_q;
  cm_fuse_mac_result_e                   result_d;

  // ===========================================================================
  // Scan masks
  // ===========================================================================
  // A scan starts at P's bit position in its first word and ends before the
  // end of the range. A word is the last one when the next word starts at or
  // past the end.
  logic                [      WORD_AW:0] word_next;
  logic                                  scan_last;
  logic                [     WORD_W-1:0] lo_mask;
  logic                [     WORD_W-1:0] hi_mask;
  logic                [     WORD_W-1:0] scan_bits;
  logic                [ WORD_BIT_W-1:0] top_bit;
  logic                [      PTR_W-1:0] scan_reach;

  assign word_next = {1'b0, word_q} + 1'b1;
  assign scan_last = {word_next, WORD_BIT_W'(0)} >= end_i;
  assign lo_mask = first_q ? ({WORD_W{1'b1}} << offset_i) : '1;
  assign hi_mask   = (scan_last && end_i[WORD_BIT_W-1:0] != '0)
                   ? ~({WORD_W{1'b1}} << end_i[WORD_BIT_W-1:0]) : '1;
  assign scan_bits = mac_rdata_i & lo_mask & hi_mask;

  always_comb begin
    top_bit = '0;
    for (int unsigned b = 0; b < WORD_W; b++) begin
      if (scan_bits[b]) begin
        top_bit = WORD_BIT_W'(b);
      end
    end
  end

  // First bit past the highest one found
  assign scan_reach = (top_bit == '1) ? {word_next, WORD_BIT_W'(0)}
                                      : {1'b0, word_q, top_bit + 1'b1};

  // ===========================================================================
  // Header bits of a job
  // ===========================================================================
  // Void and length bits first, the marker last, so a header cut short never
  // shows a full marker over a wrong length
  logic [HEADER_W-1:0] job_bits;
  logic                header_job;

  assign header_job = job_i inside {JOB_LENGTH, JOB_MARKER, JOB_VOID};

  always_comb begin
    job_bits = '0;
    unique case (job_i)
      JOB_LENGTH: job_bits = {length_i, void_i, MARKER_W'(0)};
      JOB_MARKER: job_bits = HEADER_W'({MARKER_W{1'b1}});
      JOB_VOID: job_bits = HEADER_W'(1) << VOID_POS;
      JOB_HEAD, JOB_BLANK, JOB_BODY, JOB_MAC: job_bits = '0;
    endcase
  end

  // ===========================================================================
  // Word operations
  // ===========================================================================
  logic            own_req;
  cm_fuse_mac_op_e own_op;
  logic            own_done;
  logic            stop;
  logic            bit_ready;
  logic            finish;
  logic            next_word;
  logic            header_open;

  assign own_done    = mac_done_i && op_busy_q;
  assign header_open = job_q == JOB_LENGTH && first_q && !req_hold_q;

  always_comb begin
    busy_d     = busy_q;
    word_d     = word_q;
    first_d    = first_q;
    count_d    = count_q;
    found_d    = found_q;
    reach_load = 1'b0;
    window_d   = window_q;
    bit_d      = bit_q;
    full_d     = full_q;
    align_d    = align_q;
    last_d     = last_q;
    result_d   = MAC_DONE;
    own_req    = 1'b0;
    own_op     = MAC_PROGRAM;
    stop       = 1'b0;
    bit_ready  = 1'b0;
    finish     = 1'b0;
    next_word  = 1'b0;

    if (busy_q) begin
      unique case (job_q)
        // Scans keep the first three words and the reach of the ones found.
        // The next word's read goes out in the cycle the last one is done.
        JOB_HEAD, JOB_BLANK: begin
          own_req = (!op_busy_q || (own_done && !scan_last)) && !align_q;
          own_op  = op_q;
          if (align_q) begin
            window_d = window_q >> 1;
            bit_d    = bit_q - 1'b1;
            align_d  = bit_q != WORD_BIT_W'(1'b1);
            finish   = !align_d;
          end
          if (own_done) begin
            unique case (count_q)
              2'd0: window_d[0*WORD_W+:WORD_W] = mac_rdata_i;
              2'd1: window_d[1*WORD_W+:WORD_W] = mac_rdata_i;
              2'd2: window_d[2*WORD_W+:WORD_W-1] = mac_rdata_i[WORD_W-2:0];
              2'd3: window_d = window_q;
            endcase
            count_d = count_q + 2'(count_q != '1);
            first_d = 1'b0;
            word_d  = word_next[WORD_AW-1:0];
            if (scan_bits != '0) begin
              found_d    = 1'b1;
              reach_load = 1'b1;
            end
            if (scan_last) begin
              align_d = bit_q != '0;
              finish  = bit_q == '0;
            end
          end
        end

        // A header that has begun is always finished. A header starts with
        // the first word operation of its length job, and until then an
        // abort still ends the sequence without a pulse.
        JOB_LENGTH, JOB_MARKER, JOB_VOID: begin
          if (align_q) begin
            window_d = window_q >> 1;
            bit_d    = bit_q - 1'b1;
            align_d  = bit_q != WORD_BIT_W'(1'b1);
          end else if (!op_busy_q) begin
            if (window_q == '0) begin
              finish = 1'b1;
            end else if (window_q[WORD_W-1:0] == '0) begin
              next_word = 1'b1;
            end else if (header_open && abort_i) begin
              finish   = 1'b1;
              result_d = MAC_STOPPED;
            end else begin
              own_req = 1'b1;
              first_d = first_q && !mac_req_ready_i;
            end
          end
          if (own_done) begin
            next_word = mac_result_i == MAC_DONE;
            finish    = mac_result_i != MAC_DONE;
            result_d  = mac_result_i;
          end
          if (next_word) begin
            window_d = window_q >> WORD_W;
            word_d   = word_next[WORD_AW-1:0];
          end
        end

        // Bits gather into the word at the bottom of the window. An abort
        // stops the body before its next pulse, so words that need none are
        // still gathered and passed.
        JOB_BODY: begin
          stop = abort_i;
          if (!full_q) begin
            bit_ready = 1'b1;
            if (enc_bit_valid_i) begin
              window_d[{2'b00, bit_q}] = enc_bit_i;
              bit_d                    = bit_q + 1'b1;
              full_d                   = bit_q == '1 || enc_bit_last_i;
              last_d                   = enc_bit_last_i;
            end
          end else if (!op_busy_q) begin
            if (window_q[WORD_W-1:0] == '0) begin
              next_word = 1'b1;
            end else if (abort_i && !req_hold_q) begin
              finish   = 1'b1;
              result_d = MAC_STOPPED;
            end else begin
              own_req = 1'b1;
            end
          end
          if (own_done) begin
            next_word = mac_result_i == MAC_DONE;
            finish    = mac_result_i != MAC_DONE;
            result_d  = mac_result_i;
          end
          if (next_word) begin
            finish   = last_q;
            window_d = '0;
            word_d   = word_next[WORD_AW-1:0];
            full_d   = 1'b0;
          end
        end

        JOB_MAC: begin
          own_req = !op_busy_q;
          own_op  = op_q;
          if (own_done) begin
            finish   = 1'b1;
            result_d = mac_result_i;
          end
        end
      endcase
    end

    if (finish) begin
      busy_d = 1'b0;
    end

    if (start_i) begin
      busy_d   = 1'b1;
      word_d   = word_i;
      first_d  = 1'b1;
      count_d  = '0;
      found_d  = 1'b0;
      window_d = {1'b0, job_bits, (WORD_W - 1)'(0)};
      bit_d    = header_job ? ~offset_i : offset_i;
      full_d   = 1'b0;
      align_d  = header_job && offset_i != '1;
      last_d   = 1'b0;
    end
  end

  assign done_d = busy_q && finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      word_q   <= '0;
      first_q  <= 1'b0;
      count_q  <= '0;
      found_q  <= 1'b0;
      window_q <= '0;
      bit_q    <= '0;
      full_q   <= 1'b0;
      align_q  <= 1'b0;
      last_q   <= 1'b0;
      done_q   <= 1'b0;
      result_q <= MAC_DONE;
    end else begin
      busy_q   <= busy_d;
      word_q   <= word_d;
      first_q  <= first_d;
      count_q  <= count_d;
      found_q  <= found_d;
      window_q <= window_d;
      bit_q    <= bit_d;
      full_q   <= full_d;
      align_q  <= align_d;
      last_q   <= last_d;
      done_q   <= done_d;
      result_q <= result_d;
    end
  end

  // Parameters of the job, taken at its start, and the reach of a scan.
  // Each clock gate also opens in reset, since a reset that is low from time
  // zero reaches a gated flop only at a clock edge.
  cm_gated_reg #(
      .WIDTH      (JOB_PARAM_W),
      .RESET_VALUE({JOB_HEAD, MAC_READ})
  ) u_job (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (start_i || !rst_ni),
      .d_i   ({job_i, op_i}),
      .q_o   (job_param_q)
  );

  assign job_q = cm_fuse_job_e'(job_param_q[$bits(cm_fuse_mac_op_e)+:$bits(cm_fuse_job_e)]);
  assign op_q  = cm_fuse_mac_op_e'(job_param_q[$bits(cm_fuse_mac_op_e)-1:0]);

  cm_gated_reg #(
      .WIDTH(PTR_W)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (reach_load || !rst_ni),
      .d_i   (scan_reach),
      .q_o   (reach_q)
  );

  // A request not yet taken is held, so an abort never withdraws it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_busy_q  <= 1'b0;
      req_hold_q <= 1'b0;
    end else begin
      op_busy_q  <= (op_busy_q && !own_done) || (own_req && mac_req_ready_i);
      req_hold_q <= own_req && !mac_req_ready_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign done_o          = done_q;
  assign result_o        = result_q;
  assign found_o         = found_q;
  assign reach_o         = reach_q;
  assign header_o        = cm_fuse_header_t'(window_q[HEADER_W-1:0]);
  assign body_o          = busy_q && job_q == JOB_BODY;
  assign enc_bit_ready_o = bit_ready;

  assign mac_req_valid_o = own_req;
  assign mac_req_op_o    = own_op;
  assign mac_req_word_o  = own_done ? word_next[WORD_AW-1:0] : word_q;
  assign mac_req_mask_o  = window_q[WORD_W-1:0];
  assign mac_stop_o      = stop;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic scanning;

  assign scanning = busy_q && !align_q && job_q inside {JOB_HEAD, JOB_BLANK};
`endif

  `CM_ASSERT_HANDSHAKE(a_mac_req, mac_req_valid_o, mac_req_ready_i, {
                       mac_req_op_o, mac_req_word_o, mac_req_mask_o}, clk_i, rst_ni)
  `CM_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `CM_ASSERT(a_done_own, mac_done_i |-> op_busy_q, clk_i, rst_ni)
  `CM_ASSERT(a_one_operation, mac_req_valid_o && op_busy_q |-> own_done && mac_req_ready_i, clk_i,
             rst_ni)
  `CM_ASSERT(a_request_busy, mac_req_valid_o |-> busy_q && !align_q, clk_i, rst_ni)
  `CM_ASSERT(a_done_after_busy, done_o |-> !busy_q && !op_busy_q, clk_i, rst_ni)
  `CM_ASSERT(a_scan_ops,
             start_i && job_i inside {JOB_HEAD, JOB_BLANK} |-> op_i inside {MAC_READ, MAC_MARGIN},
             clk_i, rst_ni)
  `CM_ASSERT(a_scan_inside, scanning |-> {1'b0, word_q, WORD_BIT_W'(0)} < end_i, clk_i, rst_ni)
  `CM_ASSERT(a_scan_end, scanning |-> end_i <= PTR_W'(ARRAY_BITS) && (!$past(busy_q) || $stable
                         (end_i)), clk_i, rst_ni)
  `CM_ASSERT(a_align_offset, align_q |-> bit_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_header_unstopped, busy_q && job_q != JOB_BODY |-> !mac_stop_o, clk_i, rst_ni)
  `CM_ASSERT(a_bits_in_body, enc_bit_ready_o |-> body_o && !full_q, clk_i, rst_ni)
  `CM_ASSERT(a_stopped_in_body,
             done_d && result_d == MAC_STOPPED |-> job_q == JOB_BODY || header_open, clk_i, rst_ni)
  `CM_ASSERT(a_header_start_unaborted, mac_req_valid_o && header_open |-> !abort_i, clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_valid_known, mac_req_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_ready_known, enc_bit_ready_o, clk_i, rst_ni)

  `CM_COVER(c_head_aligned, done_d && job_q == JOB_HEAD && bit_q == WORD_BIT_W'(1'b1), clk_i,
            rst_ni)
  `CM_COVER(c_body_stopped, done_d && result_d == MAC_STOPPED && job_q == JOB_BODY, clk_i, rst_ni)
  `CM_COVER(c_header_stopped, done_d && result_d == MAC_STOPPED && job_q == JOB_LENGTH, clk_i,
            rst_ni)
  `CM_COVER(c_body_passes_abort, busy_q && job_q == JOB_BODY && abort_i && next_word && !own_done,
            clk_i, rst_ni)
  `CM_COVER(c_empty_word, busy_q && next_word && !own_done, clk_i, rst_ni)
  `CM_COVER(c_scan_back_to_back, own_done && own_req && mac_req_ready_i, clk_i, rst_ni)

endmodule
