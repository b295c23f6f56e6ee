// =============================================================================
// cm_fuse_ctrl_seq.sv : load, program and raw read sequencer
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_ctrl_seq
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
    input  cm_fuse_cmd_t              cmd_i,
    // An array smaller than 2,048 bits reads only the low word address bits
    // verilator lint_off UNUSEDSIGNAL
    input  logic                [7:0] raw_word_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      raw_margin_i,
    output cm_fuse_seq_e              seq_o,
    output cm_fuse_pgm_result_e       outcome_o,
    output logic                      stray_o,
    input  logic                      lock_i,
    input  logic                      closed_i,
    output cm_fuse_err_t              err_o,
    output cm_fuse_event_t            event_o,

    input logic supply_ok_i,
    input logic dist_req_i,
    input logic cap_busy_i,

    // Image flags
    output logic clear_o,
    output logic pend_all_o,
    output logic clean_o,

    // Encoder
    output logic        len_start_o,
    input  logic        len_done_i,
    input  logic [11:0] len_i,
    input  logic [ 5:0] records_i,
    output logic        bits_start_o,
    input  logic        enc_busy_i,

    // Decoder
    output logic             dec_start_o,
    output logic             dec_records_o,
    output logic [LEN_W-1:0] dec_len_o,
    input  logic             dec_done_i,
    input  logic             dec_crc_ok_i,
    input  logic             dec_format_err_i,

    // Word jobs
    output logic                              job_start_o,
    output cm_fuse_job_e                      job_o,
    output cm_fuse_mac_op_e                   job_op_o,
    output logic                [WORD_AW-1:0] job_word_o,
    output logic                [  LEN_W-1:0] job_length_o,
    output logic                              job_void_o,
    output logic                              abort_o,
    input  logic                              job_done_i,
    input  cm_fuse_mac_result_e               job_result_i,
    input  logic                              found_i,
    input  logic                [   BIT_AW:0] reach_i,
    input  cm_fuse_header_t                   header_i,

    // P and the end of the scanned range, or of the session or filler at P,
    // which is also the end of the window for pulses. Both are loaded here
    // and held by the controller.
    input  logic [BIT_AW:0] ptr_i,
    output logic            ptr_load_o,
    output logic [BIT_AW:0] ptr_next_o,
    input  logic [BIT_AW:0] end_i,
    output logic            end_load_o,
    output logic [BIT_AW:0] end_next_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PTR_W = BIT_AW + 1;
  localparam int unsigned SESSION_LEN_W = LEN_W + 1;
  localparam int unsigned SUM_W = ((PTR_W > SESSION_LEN_W) ? PTR_W : SESSION_LEN_W) + 1;
  localparam logic [SUM_W-1:0] ARRAY_END = SUM_W'(ARRAY_BITS);

  `CM_STATIC_ASSERT(s_array_size,
                    ARRAY_BITS >= 64 && ARRAY_BITS <= FUSE_BITS && (1 << BIT_AW) == ARRAY_BITS)

  // ===========================================================================
  // State
  // ===========================================================================
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD_START,
    ST_LOAD_HEAD,
    ST_LOAD_PARSE,
    ST_LOAD_DEC,
    ST_LOAD_END,
    ST_RAW,
    ST_PGM_START,
    ST_PGM_LEN,
    ST_BLANK_START,
    ST_BLANK,
    ST_FILL_END,
    ST_FILL_FIT,
    ST_ENABLE,
    ST_LENGTH,
    ST_MARKER,
    ST_BODY,
    ST_VOID,
    ST_READ_BACK,
    ST_DISABLE,
    ST_PGM_END
  } state_e;

  state_e                            state_q;
  state_e                            state_d;
  cm_fuse_seq_e                      seq_q;
  cm_fuse_seq_e                      seq_d;
  logic                              ptr_load;
  logic                              end_load;
  logic                              fill_mode_q;
  logic                              fill_mode_d;
  logic                              abort_q;
  logic                              abort_d;
  logic                              fail_q;
  logic                              fail_d;
  logic                              header_fail_q;
  logic                              header_fail_d;
  logic                              failed_at_q;
  logic                              failed_at_d;
  cm_fuse_pgm_result_e               outcome_q;
  cm_fuse_pgm_result_e               outcome_d;
  logic                              dec_start_q;
  logic                              dec_start_d;
  logic                              dec_records_q;
  logic                              dec_records_d;
  logic                              len_start_q;
  logic                              len_start_d;
  logic                              bits_start_q;
  logic                              bits_start_d;

  // ===========================================================================
  // Pointer adder
  // ===========================================================================
  // One adder serves every sum: P + 16 unless a state needs another. P is
  // loaded from it only, so it also passes the end and zero. The length of
  // a header is the distance from P to the end.
  logic                [  SUM_W-1:0] add_a;
  logic                [  SUM_W-1:0] add_b;
  logic                              add_sub;
  logic                [  SUM_W-1:0] sum;
  logic                              fits;
  logic                [WORD_AW-1:0] ptr_word;

  assign ptr_word = ptr_i[BIT_AW-1:WORD_BIT_W];

  always_comb begin
    add_a   = SUM_W'(ptr_i);
    add_b   = SUM_W'(HEADER_W);
    add_sub = 1'b0;
    unique case (state_q)
      ST_LOAD_START: begin
        add_a = '0;
        add_b = '0;
      end
      ST_MARKER, ST_BODY: begin
        if ((fill_mode_q || state_q == ST_BODY) && job_result_i == MAC_DONE) begin
          add_a = SUM_W'(end_i);
          add_b = '0;
        end
      end
      ST_VOID: begin
        if (!fail_q) begin
          add_a = SUM_W'(end_i);
          add_b = '0;
        end
      end
      ST_LOAD_PARSE, ST_LOAD_DEC, ST_READ_BACK: add_b = SUM_W'(header_i.length);
      ST_BLANK_START: add_b = SUM_W'(len_i);
      ST_BLANK: begin
        add_a   = SUM_W'(reach_i);
        add_b   = SUM_W'(ptr_i);
        add_sub = 1'b1;
      end
      ST_FILL_END: add_b = SUM_W'(end_i);
      ST_ENABLE: begin
        add_a   = SUM_W'(end_i);
        add_b   = SUM_W'(ptr_i);
        add_sub = 1'b1;
      end
      ST_FILL_FIT: begin
        add_a = SUM_W'(end_i);
        add_b = SUM_W'(len_i);
      end
      ST_IDLE, ST_LOAD_HEAD, ST_LOAD_END, ST_RAW, ST_PGM_START, ST_PGM_LEN, ST_LENGTH,
          ST_DISABLE, ST_PGM_END:
      add_b = SUM_W'(HEADER_W);
    endcase
  end

  assign sum  = add_a + (add_sub ? ~add_b : add_b) + SUM_W'(add_sub);
  assign fits = sum <= ARRAY_END;

  // ===========================================================================
  // Filler length
  // ===========================================================================
  // The smallest length at least the reach that holds every stray one of the
  // length field. Below the highest stray one that the reach lacks the
  // length takes the stray bits, above it the reach.
  logic [LEN_W-1:0] reach_len;
  logic [LEN_W-1:0] fill_len;

  assign reach_len = (sum < SUM_W'(MIN_LEN)) ? LEN_W'(MIN_LEN) : sum[LEN_W-1:0];

  always_comb begin
    logic lacking;
    lacking = 1'b0;
    for (int i = LEN_W - 1; i >= 0; i--) begin
      lacking     = lacking || (header_i.length[i] && !reach_len[i]);
      fill_len[i] = lacking ? header_i.length[i] : reach_len[i];
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  logic               abort;
  logic               launch;
  cm_fuse_job_e       job;
  logic               pend_load;
  logic               header_ok;
  logic               header_start;
  logic               session;
  logic         [5:0] records;
  logic               load_start;
  logic               load_end;
  logic               program_end;
  logic               raw_end;

  // A header counts as a session when the load would skip it by its length
  assign header_ok = header_i.marker == '1 && header_i.length >= LEN_W'(MIN_LEN) && fits;

  // ABORT acts from the cycle its command pulse arrives, which is the last
  // cycle that can still keep the next pulse or header start
  assign abort = abort_q || (cmd_i.abort_req && seq_q == SEQ_PROGRAM);

  always_comb begin
    state_d       = state_q;
    seq_d         = seq_q;
    ptr_load      = 1'b0;
    end_load      = 1'b0;
    fill_mode_d   = fill_mode_q;
    abort_d       = abort;
    fail_d        = fail_q;
    header_fail_d = header_fail_q;
    failed_at_d   = failed_at_q;
    outcome_d     = outcome_q;
    dec_start_d   = 1'b0;
    dec_records_d = dec_records_q;
    len_start_d   = 1'b0;
    bits_start_d  = 1'b0;

    launch        = 1'b0;
    job           = JOB_HEAD;
    job_op_o      = MAC_READ;
    job_word_o    = ptr_word;
    header_start  = 1'b0;
    stray_o       = 1'b0;
    clear_o       = 1'b0;
    clean_o       = 1'b0;
    pend_load     = 1'b0;
    session       = 1'b0;
    records       = '0;
    load_start    = 1'b0;
    load_end      = 1'b0;
    program_end   = 1'b0;
    raw_end       = 1'b0;
    err_o         = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (cmd_i.load_start) begin
          seq_d   = SEQ_LOAD;
          state_d = ST_LOAD_START;
        end else if (cmd_i.program_start) begin
          seq_d         = SEQ_PROGRAM;
          abort_d       = 1'b0;
          fail_d        = 1'b0;
          header_fail_d = 1'b0;
          state_d       = ST_PGM_START;
        end else if (cmd_i.raw_start) begin
          seq_d      = SEQ_RAW;
          launch     = 1'b1;
          job        = JOB_MAC;
          job_op_o   = raw_margin_i ? MAC_MARGIN : MAC_READ;
          job_word_o = raw_word_i[WORD_AW-1:0];
          state_d    = ST_RAW;
        end
      end

      // -----------------------------------------------------------------------
      // Load
      // -----------------------------------------------------------------------
      // A capture taken before the load began writes first, so its dirty bit
      // counts for DISCARDED and the clear then removes it
      ST_LOAD_START: begin
        if (!cap_busy_i) begin
          clear_o     = 1'b1;
          load_start  = 1'b1;
          ptr_load    = 1'b1;
          failed_at_d = 1'b0;
          state_d     = ST_LOAD_HEAD;
        end
      end

      ST_LOAD_HEAD: begin
        if (!fits) begin
          state_d = ST_LOAD_END;
        end else begin
          launch  = 1'b1;
          state_d = ST_LOAD_PARSE;
        end
      end

      // A header cut short ends the data, since nothing is programmed past
      // a header that was not completed
      ST_LOAD_PARSE: begin
        if (job_done_i) begin
          if (header_i == '0) begin
            state_d = ST_LOAD_END;
          end else if (header_i.marker != '1) begin
            stray_o = 1'b1;
            state_d = ST_LOAD_END;
          end else if (!header_ok) begin
            err_o[ERR_FORMAT] = 1'b1;
            state_d           = ST_LOAD_END;
          end else begin
            session = 1'b1;
            if (header_i.void_bit) begin
              ptr_load = 1'b1;
              state_d  = ST_LOAD_HEAD;
            end else if (header_i.length < LEN_W'(MIN_DATA_LEN)) begin
              err_o[ERR_CRC] = 1'b1;
              ptr_load       = 1'b1;
              state_d        = ST_LOAD_HEAD;
            end else begin
              dec_start_d   = 1'b1;
              dec_records_d = 1'b0;
              state_d       = ST_LOAD_DEC;
            end
          end
        end
      end

      ST_LOAD_DEC: begin
        if (dec_done_i) begin
          if (!dec_records_q && dec_crc_ok_i) begin
            dec_start_d   = 1'b1;
            dec_records_d = 1'b1;
          end else if (!dec_records_q) begin
            err_o[ERR_CRC] = 1'b1;
            ptr_load       = 1'b1;
            state_d        = ST_LOAD_HEAD;
          end else if (dec_format_err_i) begin
            err_o[ERR_FORMAT] = 1'b1;
            state_d           = ST_LOAD_END;
          end else begin
            ptr_load = 1'b1;
            state_d  = ST_LOAD_HEAD;
          end
        end
      end

      ST_LOAD_END: begin
        pend_load = 1'b1;
        load_end  = 1'b1;
        seq_d     = SEQ_IDLE;
        state_d   = ST_IDLE;
      end

      // -----------------------------------------------------------------------
      // Raw read
      // -----------------------------------------------------------------------
      ST_RAW: begin
        if (job_done_i) begin
          raw_end = 1'b1;
          seq_d   = SEQ_IDLE;
          state_d = ST_IDLE;
        end
      end

      // -----------------------------------------------------------------------
      // Program
      // -----------------------------------------------------------------------
      // A capture taken before PROGRAM writes first and joins the session
      ST_PGM_START: begin
        if (!cap_busy_i) begin
          if (!supply_ok_i || lock_i || closed_i) begin
            err_o[ERR_NO_SUPPLY] = !supply_ok_i;
            err_o[ERR_FORMAT]    = lock_i;
            err_o[ERR_CLOSED]    = closed_i;
            outcome_d            = PGM_REFUSED;
            state_d              = ST_PGM_END;
          end else begin
            len_start_d = 1'b1;
            state_d     = ST_PGM_LEN;
          end
        end
      end

      ST_PGM_LEN: begin
        if (len_done_i && records_i == '0) begin
          outcome_d = PGM_NOTHING;
          state_d   = ST_DISABLE;
        end else if (len_done_i) begin
          state_d = ST_BLANK_START;
        end
      end

      ST_BLANK_START: begin
        if (len_i > SESSION_LEN_W'(MAX_LEN) || !fits) begin
          err_o[ERR_NO_FIT] = 1'b1;
          outcome_d         = PGM_REFUSED;
          state_d           = ST_DISABLE;
        end else begin
          end_load = 1'b1;
          launch   = 1'b1;
          job      = JOB_BLANK;
          state_d  = ST_BLANK;
        end
      end

      // The filler reaches past the last one found and agrees with the ones
      // already in its own length field. Its length waits in the end register
      // for one cycle.
      ST_BLANK: begin
        if (job_done_i && found_i) begin
          end_load = 1'b1;
          state_d  = ST_FILL_END;
        end else if (job_done_i) begin
          fill_mode_d  = 1'b0;
          header_start = 1'b1;
        end
      end

      // The filler's end is checked before it is kept, because the end
      // register would wrap past twice the array on a small array.
      ST_FILL_END: begin
        if (!fits) begin
          err_o[ERR_NO_FIT] = 1'b1;
          outcome_d         = PGM_REFUSED;
          state_d           = ST_DISABLE;
        end else begin
          end_load = 1'b1;
          state_d  = ST_FILL_FIT;
        end
      end

      ST_FILL_FIT: begin
        if (!fits) begin
          err_o[ERR_NO_FIT] = 1'b1;
          outcome_d         = PGM_REFUSED;
          state_d           = ST_DISABLE;
        end else begin
          fill_mode_d  = 1'b1;
          header_start = 1'b1;
        end
      end

      // An abort in the setup still ends before the header's first word
      ST_ENABLE: begin
        if (job_done_i && abort) begin
          outcome_d = PGM_ABORTED;
          state_d   = ST_DISABLE;
        end else if (job_done_i) begin
          launch  = 1'b1;
          job     = JOB_LENGTH;
          state_d = ST_LENGTH;
        end
      end

      // A header goes on to its end once its first word operation is asked
      // for, and a verified session header on to the body, which an abort
      // stops before its next pulse
      ST_LENGTH, ST_MARKER, ST_BODY: begin
        if (job_done_i) begin
          unique case (job_result_i)
            MAC_DONE: begin
              if (state_q == ST_LENGTH) begin
                launch  = 1'b1;
                job     = JOB_MARKER;
                state_d = ST_MARKER;
              end else if (state_q == ST_MARKER && fill_mode_q) begin
                ptr_load = 1'b1;
                session  = 1'b1;
                state_d  = ST_BLANK_START;
              end else if (state_q == ST_MARKER) begin
                launch       = 1'b1;
                job          = JOB_BODY;
                job_word_o   = sum[BIT_AW-1:WORD_BIT_W];
                bits_start_d = 1'b1;
                state_d      = ST_BODY;
              end else begin
                clean_o   = 1'b1;
                ptr_load  = 1'b1;
                session   = 1'b1;
                records   = records_i;
                outcome_d = PGM_OK;
                state_d   = ST_DISABLE;
              end
            end
            MAC_FAIL: begin
              err_o[ERR_PROGRAM] = 1'b1;
              fail_d             = 1'b1;
              header_fail_d      = state_q != ST_BODY;
              outcome_d          = PGM_FAILED;
              launch             = 1'b1;
              job                = JOB_VOID;
              state_d            = ST_VOID;
            end
            MAC_NO_SUPPLY: begin
              err_o[ERR_NO_SUPPLY] = 1'b1;
              fail_d               = 1'b1;
              outcome_d            = PGM_FAILED;
              launch               = 1'b1;
              job_op_o             = MAC_MARGIN;
              state_d              = ST_READ_BACK;
            end
            // A length job stopped before its first word leaves no pulse
            MAC_STOPPED: begin
              if (state_q == ST_LENGTH) begin
                outcome_d = PGM_ABORTED;
                state_d   = ST_DISABLE;
              end else begin
                launch  = 1'b1;
                job     = JOB_VOID;
                state_d = ST_VOID;
              end
            end
          endcase
        end
      end

      // The void bit's own result is ignored: a session that stays unvoided
      // fails its CRC at the next load
      ST_VOID: begin
        if (job_done_i && fail_q) begin
          launch   = 1'b1;
          job_op_o = MAC_MARGIN;
          state_d  = ST_READ_BACK;
        end else if (job_done_i) begin
          ptr_load  = 1'b1;
          session   = 1'b1;
          outcome_d = PGM_ABORTED;
          state_d   = ST_DISABLE;
        end
      end

      // The header is read back with a margin read and parsed as the load
      // does. A cut header leaves P at S for a filler, unless a header fuse
      // has failed there before, which the filler would need again.
      ST_READ_BACK: begin
        if (job_done_i) begin
          if (header_ok) begin
            ptr_load = 1'b1;
            session  = 1'b1;
          end else if (header_i.marker == '1 || failed_at_q) begin
            err_o[ERR_CLOSED] = 1'b1;
          end else begin
            failed_at_d = header_fail_q;
          end
          state_d = ST_DISABLE;
        end
      end

      ST_DISABLE: begin
        if (job_done_i) begin
          state_d = ST_PGM_END;
        end
      end

      // A bit pass cut short by an abort or failure drains first
      ST_PGM_END: begin
        if (!enc_busy_i) begin
          program_end = 1'b1;
          seq_d       = SEQ_IDLE;
          state_d     = ST_IDLE;
        end
      end
    endcase

    // A header starts with program enable, unless an abort ends the sequence
    // there
    if (header_start && abort) begin
      outcome_d = PGM_ABORTED;
      state_d   = ST_DISABLE;
    end else if (header_start) begin
      launch   = 1'b1;
      job      = JOB_MAC;
      job_op_o = MAC_ENABLE;
      state_d  = ST_ENABLE;
    end

    // Program enable falls through the hold after every program sequence
    if (state_d == ST_DISABLE && state_q != ST_DISABLE) begin
      launch   = 1'b1;
      job      = JOB_MAC;
      job_op_o = MAC_DISABLE;
    end

    // A scan ends 16 bits past P unless it is a blank check
    if (launch && job == JOB_HEAD) begin
      end_load = 1'b1;
    end

    // A failed header fuse is remembered only while P stays. P moves
    // whenever it is loaded, except at the load's start.
    if (ptr_load) begin
      failed_at_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_LOAD_START;
      seq_q         <= SEQ_LOAD;
      fill_mode_q   <= 1'b0;
      abort_q       <= 1'b0;
      fail_q        <= 1'b0;
      header_fail_q <= 1'b0;
      failed_at_q   <= 1'b0;
      outcome_q     <= PGM_NONE;
      dec_start_q   <= 1'b0;
      dec_records_q <= 1'b0;
      len_start_q   <= 1'b0;
      bits_start_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      seq_q         <= seq_d;
      fill_mode_q   <= fill_mode_d;
      abort_q       <= abort_d;
      fail_q        <= fail_d;
      header_fail_q <= header_fail_d;
      failed_at_q   <= failed_at_d;
      outcome_q     <= outcome_d;
      dec_start_q   <= dec_start_d;
      dec_records_q <= dec_records_d;
      len_start_q   <= len_start_d;
      bits_start_q  <= bits_start_d;
    end
  end

  // ===========================================================================
  // Distribute requests
  // ===========================================================================
  // A request during the load's read passes is covered by the marking at
  // their end
  logic dist_seen_q;
  logic dist_request;

  assign dist_request = cmd_i.distribute_req || (dist_req_i && !dist_seen_q);
  assign pend_all_o   = pend_load || (dist_request && seq_q != SEQ_LOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_seen_q <= 1'b0;
    end else begin
      dist_seen_q <= dist_req_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign job_start_o = launch;
  assign job_o = job;
  assign ptr_load_o = ptr_load;
  assign ptr_next_o = sum[PTR_W-1:0];
  assign end_load_o = end_load;
  assign end_next_o = (state_q == ST_BLANK) ? PTR_W'(fill_len) : sum[PTR_W-1:0];
  assign job_length_o = sum[LEN_W-1:0];
  assign job_void_o = fill_mode_q;
  assign abort_o = abort;

  assign len_start_o = len_start_q;
  assign bits_start_o = bits_start_q;
  assign dec_start_o = dec_start_q;
  assign dec_records_o = dec_records_q;
  assign dec_len_o = header_i.length;

  assign seq_o = seq_q;
  assign outcome_o = outcome_q;

  assign event_o = '{
          raw_end: raw_end,
          program_end: program_end,
          load_end: load_end,
          load_start: load_start,
          session: session,
          records: records,
          pulse: 1'b0,
          retry: 1'b0,
          unrepairable: 1'b0
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic blank_found;

  assign blank_found = state_q == ST_BLANK && job_done_i && found_i;
`endif

  `CM_ASSERT(a_seq_idle, (state_q == ST_IDLE) == (seq_q == SEQ_IDLE), clk_i, rst_ni)
  `CM_ASSERT(a_dec_done_awaited, dec_done_i |-> state_q == ST_LOAD_DEC, clk_i, rst_ni)
  `CM_ASSERT(a_start_idle,
             cmd_i.load_start || cmd_i.program_start || cmd_i.raw_start |-> state_q == ST_IDLE,
             clk_i, rst_ni)
  `CM_ASSERT(a_pointer_range, ptr_i <= PTR_W'(ARRAY_BITS) && end_i <= PTR_W'(ARRAY_BITS), clk_i,
             rst_ni)
  `CM_ASSERT(a_pointer_forward, seq_q != SEQ_IDLE && $past(seq_q != SEQ_IDLE && !load_start)
                                |-> ptr_i >= $past(ptr_i), clk_i, rst_ni)
  `CM_ASSERT(a_window_order,
             state_q inside {ST_LENGTH, ST_MARKER, ST_BODY, ST_VOID} |-> ptr_i < end_i, clk_i,
             rst_ni)
  `CM_ASSERT(a_room_for_header, launch && job == JOB_HEAD |-> fits, clk_i, rst_ni)
  `CM_ASSERT(a_filler_inside, blank_found |-> sum <= SUM_W'(len_i) && sum != '0, clk_i, rst_ni)
  `CM_ASSERT(a_filler_stray, blank_found |-> (fill_len & header_i.length) == header_i.length,
             clk_i, rst_ni)
  `CM_ASSERT(a_filler_reach, blank_found |-> fill_len >= reach_len, clk_i, rst_ni)
  `CM_ASSERT(a_session_held,
             seq_q == SEQ_PROGRAM && !(state_q inside {ST_PGM_START, ST_PGM_LEN}) |-> $stable
             ({len_i, records_i}), clk_i, rst_ni)
  `CM_ASSERT(a_session_length,
             launch && job == JOB_LENGTH && !fill_mode_q |-> job_length_o == len_i[LEN_W-1:0],
             clk_i, rst_ni)
  `CM_ASSERT(a_enable_at_header, launch && job_op_o == MAC_ENABLE |-> !abort, clk_i, rst_ni)
  `CM_ASSERT(a_header_unaborted, launch && job == JOB_LENGTH |-> !abort, clk_i, rst_ni)
  `CM_ASSERT(a_job_in_sequence, launch |-> seq_d != SEQ_IDLE, clk_i, rst_ni)
  `CM_ASSERT(a_dec_in_load, dec_start_o |-> state_q == ST_LOAD_DEC, clk_i, rst_ni)
  `CM_ASSERT(a_result_set, program_end |-> outcome_q != PGM_NONE, clk_i, rst_ni)
  `CM_ASSERT(a_clear_settled, clear_o |-> !cap_busy_i, clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_launch_known, job_start_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_status_known, {seq_o, outcome_o, stray_o}, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_events_known, {err_o, event_o}, clk_i, rst_ni)

  `CM_COVER(c_stray_end, stray_o, clk_i, rst_ni)
  `CM_COVER(c_format_error, err_o[ERR_FORMAT] && seq_q == SEQ_LOAD, clk_i, rst_ni)
  `CM_COVER(c_crc_skip, err_o[ERR_CRC], clk_i, rst_ni)
  `CM_COVER(c_filler, state_q == ST_MARKER && fill_mode_q && job_done_i && job_result_i == MAC_DONE,
            clk_i, rst_ni)
  `CM_COVER(
      c_filler_superset,
      state_q == ST_BLANK && job_done_i && found_i && fill_len != (reach_len | header_i.length),
      clk_i, rst_ni)
  `CM_COVER(c_abort_at_header, header_start && abort, clk_i, rst_ni)
  `CM_COVER(c_abort_at_setup_end, state_q == ST_ENABLE && job_done_i && !abort_q && abort, clk_i,
            rst_ni)
  `CM_COVER(c_abort_voids, state_q == ST_VOID && !fail_q, clk_i, rst_ni)
  `CM_COVER(c_abort_passed,
            state_q == ST_BODY && job_done_i && job_result_i == MAC_DONE && abort_q, clk_i, rst_ni)
  `CM_COVER(c_fail_read_back, state_q == ST_READ_BACK && job_done_i, clk_i, rst_ni)
  `CM_COVER(
      c_closed_second_failure,
      state_q == ST_READ_BACK && job_done_i && !header_ok && header_i.marker != '1 && failed_at_q,
      clk_i, rst_ni)
  `CM_COVER(c_distribute_in_load, dist_request && seq_q == SEQ_LOAD, clk_i, rst_ni)
  `CM_COVER(c_capture_at_start, state_q inside {ST_LOAD_START, ST_PGM_START} && cap_busy_i, clk_i,
            rst_ni)

endmodule
