// =============================================================================
// cm_mbist_seq_prog.sv : program store, check and element stepping
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_seq_prog
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff samples the reset alongside the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Run configuration
    input cm_alg_e               alg_i,
    input logic    [PAUSE_W-1:0] pause_len_i,

    // Store access from the register port
    input  logic                       ucode_we_i,
    input  logic        [UCODE_AW-1:0] ucode_addr_i,
    input  cm_uc_word_t                ucode_wdata_i,
    output cm_uc_word_t                ucode_rdata_o,

    // Program check
    input  logic             check_run_i,
    output logic             check_done_o,
    output logic [ERR_W-1:0] check_err_o,

    // Element stepping
    input  logic                   phase_start_i,
    input  cm_run_e                run_i,
    input  logic       [BKG_W-1:0] last_pass_i,
    input  logic                   abort_i,
    input  logic                   read_credit_i,
    input  logic                   addr_last_i,
    output cm_seq_op_t             op_o,
    output logic                   phase_done_o
);

  // ===========================================================================
  // March C- ROM
  // ===========================================================================
  function automatic cm_uc_word_t elem_word(cm_order_e order);
    cm_uc_word_t elem;
    elem                  = '{arg: '0, code: UC_ELEM};
    elem.arg[UC_ARG_DOWN] = (order == ORDER_DOWN);
    return elem;
  endfunction

  function automatic cm_uc_word_t op_word(cm_uc_code_e code, logic pol);
    cm_uc_word_t op;
    op                 = '{arg: '0, code: code};
    op.arg[UC_ARG_POL] = pol;
    return op;
  endfunction

  localparam cm_uc_word_t END_WORD = '{arg: '0, code: UC_END};

  // {up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)}
  function automatic cm_uc_word_t rom_word(logic [UCODE_AW-1:0] index);
    case (index)
      6'd0:    return elem_word(ORDER_UP);
      6'd1:    return op_word(UC_WRITE, 1'b0);
      6'd2:    return elem_word(ORDER_UP);
      6'd3:    return op_word(UC_READ, 1'b0);
      6'd4:    return op_word(UC_WRITE, 1'b1);
      6'd5:    return elem_word(ORDER_UP);
      6'd6:    return op_word(UC_READ, 1'b1);
      6'd7:    return op_word(UC_WRITE, 1'b0);
      6'd8:    return elem_word(ORDER_DOWN);
      6'd9:    return op_word(UC_READ, 1'b0);
      6'd10:   return op_word(UC_WRITE, 1'b1);
      6'd11:   return elem_word(ORDER_DOWN);
      6'd12:   return op_word(UC_READ, 1'b1);
      6'd13:   return op_word(UC_WRITE, 1'b0);
      6'd14:   return elem_word(ORDER_UP);
      6'd15:   return op_word(UC_READ, 1'b0);
      default: return END_WORD;
    endcase
  endfunction

  localparam logic [UCODE_AW-1:0] ROM_LAST_ELEM = 6'd14;

  // ===========================================================================
  // Microcode store
  // ===========================================================================
  // A write is registered before it lands, one cycle later, so that the
  // enable of every word's clock gate leaves a flop. Every clock gate also
  // opens in reset, because a simulator applies a reset that is low from time
  // zero only at a clock edge.
  logic                          write_q;
  logic        [   UCODE_AW-1:0] write_addr_q;
  cm_uc_word_t                   write_data_q;
  cm_uc_word_t [UCODE_DEPTH-1:0] store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      write_q      <= ucode_we_i;
      write_addr_q <= ucode_addr_i;
      write_data_q <= ucode_wdata_i;
    end
  end

  for (genvar w = 0; w < UCODE_DEPTH; w++) begin : g_store
    logic word_we;

    assign word_we = write_q && (write_addr_q == UCODE_AW'(unsigned'(w)));

    cm_gated_reg #(
        .WIDTH($bits(cm_uc_word_t))
    ) u_word (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (word_we || !rst_ni),
        .d_i   (write_data_q),
        .q_o   (store[w])
    );
  end

  assign ucode_rdata_o = store[ucode_addr_i];

  // ===========================================================================
  // Read ports
  // ===========================================================================
  logic        [UCODE_AW-1:0] ptr_q;
  logic        [UCODE_AW-1:0] scan_ptr_q;
  logic        [UCODE_AW-1:0] last_elem_ptr_q;
  logic        [UCODE_AW-1:0] read_ptr;
  logic        [UCODE_AW-1:0] next_ptr;
  cm_uc_word_t                word;
  cm_uc_word_t                first_word;
  logic        [UCODE_AW-1:0] last_elem_ptr;
  logic                       next_op;
  // Only the code of the following word is needed, to find the list end
  /* verilator lint_off UNUSEDSIGNAL */
  cm_uc_word_t                next_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_ptr = check_run_i ? scan_ptr_q : ptr_q;
  assign next_ptr = ptr_q + UCODE_AW'(1'b1);

  always_comb begin
    if (alg_i == ALG_ROM) begin
      word          = rom_word(read_ptr);
      next_word     = rom_word(next_ptr);
      first_word    = rom_word('0);
      last_elem_ptr = ROM_LAST_ELEM;
    end else begin
      word          = store[read_ptr];
      next_word     = store[next_ptr];
      first_word    = store[0];
      last_elem_ptr = last_elem_ptr_q;
    end
  end

  assign next_op = (next_word.code == UC_READ) || (next_word.code == UC_WRITE);

  // ===========================================================================
  // Program check
  // ===========================================================================
  // One word per cycle from word 0, stopping at END or at the first fault.
  logic                in_elem_q;
  logic                in_pause_q;
  logic [  RCNT_W-1:0] op_count_q;
  logic                in_elem_d;
  logic                in_pause_d;
  logic [  RCNT_W-1:0] op_count_d;
  logic [UCODE_AW-1:0] last_elem_ptr_d;
  logic [   ERR_W-1:0] fault;
  logic                end_found;

  // Read count of every element, one slot per pair of words (an element with
  // operations takes at least two), so the count is known at its first
  // operation. The ROM's elements hold at most one read each.
  localparam int unsigned SLOTS = UCODE_DEPTH / 2;

  logic [   SLOTS-1:0][RPOS_W-1:0] rlast_table;
  logic [  RCNT_W-1:0]             reads_q;
  logic [  RCNT_W-1:0]             reads_d;
  logic [UCODE_AW-1:0]             scan_elem_q;
  logic [UCODE_AW-1:0]             scan_elem_d;
  logic                            table_we;
  logic [  RPOS_W-1:0]             table_value;
  logic [  RPOS_W-1:0]             decode_rlast;

  assign table_value = (reads_q == '0) ? '0 : RPOS_W'(reads_q - RCNT_W'(1'b1));

  always_comb begin
    in_elem_d       = in_elem_q;
    in_pause_d      = in_pause_q;
    op_count_d      = op_count_q;
    last_elem_ptr_d = last_elem_ptr_q;
    fault           = '0;
    end_found       = 1'b0;
    reads_d         = reads_q;
    scan_elem_d     = scan_elem_q;
    table_we        = 1'b0;

    unique case (word.code)
      UC_END: begin
        end_found = 1'b1;
        table_we  = in_elem_q;
        if (in_elem_q && op_count_q == '0) begin
          fault[ERR_EMPTY_ELEM] = 1'b1;
        end
      end

      UC_ELEM: begin
        table_we    = in_elem_q;
        scan_elem_d = scan_ptr_q;
        reads_d     = '0;
        if (in_elem_q && op_count_q == '0) begin
          fault[ERR_EMPTY_ELEM] = 1'b1;
        end
        in_elem_d  = !word.arg[UC_ARG_PAUSE];
        in_pause_d = word.arg[UC_ARG_PAUSE];
        op_count_d = '0;
        if (!word.arg[UC_ARG_PAUSE]) begin
          last_elem_ptr_d = scan_ptr_q;
        end
      end

      UC_READ, UC_WRITE: begin
        if (in_pause_q) begin
          fault[ERR_PAUSE_IN_ELEM] = 1'b1;
        end else if (!in_elem_q) begin
          fault[ERR_EMPTY_ELEM] = 1'b1;
        end else if (op_count_q == RCNT_W'(MAX_OPS)) begin
          fault[ERR_LONG_ELEM] = 1'b1;
        end else begin
          op_count_d = op_count_q + RCNT_W'(1'b1);
          reads_d    = reads_q + RCNT_W'(word.code == UC_READ);
        end
      end
    endcase

    if (fault == '0 && !end_found && scan_ptr_q == UCODE_AW'(UCODE_DEPTH - 1)) begin
      fault[ERR_NO_END] = 1'b1;
    end
  end

  assign check_done_o = check_run_i && (end_found || fault != '0);
  assign check_err_o  = check_run_i ? fault : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q      <= '0;
      in_elem_q       <= 1'b0;
      in_pause_q      <= 1'b0;
      op_count_q      <= '0;
      last_elem_ptr_q <= '0;
      reads_q         <= '0;
      scan_elem_q     <= '0;
    end else if (!check_run_i || check_done_o) begin
      reads_q     <= '0;
      scan_elem_q <= '0;
      scan_ptr_q  <= '0;
      in_elem_q   <= 1'b0;
      in_pause_q  <= 1'b0;
      op_count_q  <= '0;
      if (check_run_i) begin
        last_elem_ptr_q <= last_elem_ptr_d;
      end
    end else begin
      scan_ptr_q      <= scan_ptr_q + UCODE_AW'(1'b1);
      in_elem_q       <= in_elem_d;
      in_pause_q      <= in_pause_d;
      op_count_q      <= op_count_d;
      last_elem_ptr_q <= last_elem_ptr_d;
      reads_q         <= reads_d;
      scan_elem_q     <= scan_elem_d;
    end
  end

  // Read count table, one clock gate per slot
  for (genvar t = 0; t < SLOTS; t++) begin : g_rlast
    logic slot_we;

    assign slot_we = check_run_i && table_we &&
                     (scan_elem_q[UCODE_AW-1:1] == (UCODE_AW - 1)'(unsigned'(t)));

    cm_gated_reg #(
        .WIDTH(RPOS_W)
    ) u_slot (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (slot_we || !rst_ni),
        .d_i   (table_value),
        .q_o   (rlast_table[t])
    );
  end


  // ===========================================================================
  // Element stepping
  // ===========================================================================
  typedef enum logic [1:0] {
    EL_IDLE   = 2'd0,
    EL_DECODE = 2'd1,
    EL_OPS    = 2'd2,
    EL_PAUSE  = 2'd3
  } step_state_e;

  step_state_e                step_q;
  step_state_e                step_d;
  logic        [   BKG_W-1:0] pass_q;
  logic        [   BKG_W-1:0] pass_d;
  logic        [UCODE_AW-1:0] ptr_d;
  logic        [UCODE_AW-1:0] elem_ptr_q;
  logic        [UCODE_AW-1:0] elem_ptr_d;
  logic        [  ELEM_W-1:0] elem_q;
  logic        [  ELEM_W-1:0] elem_d;
  logic        [  RPOS_W-1:0] rpos_q;
  logic        [  RPOS_W-1:0] rpos_d;
  logic        [  RPOS_W-1:0] rlast_q;
  logic        [  RPOS_W-1:0] rlast_d;
  cm_order_e                  order_q;
  cm_order_e                  order_d;
  cm_step_e                   stepping_q;
  cm_step_e                   stepping_d;
  logic                       first_q;
  logic                       first_d;
  logic                       last_elem_q;
  logic                       last_elem_d;
  logic        [ PAUSE_W-1:0] pause_q;
  logic        [ PAUSE_W-1:0] pause_d;

  // END with passes left decodes word 0 in the same cycle, so a background
  // change costs no more than an element change. The last pause cycle
  // decodes the next word, so a pause adds exactly its length.
  logic                       decode_now;
  logic                       pass_wrap;
  logic                       phase_end;
  cm_uc_word_t                decode_word;
  logic        [UCODE_AW-1:0] decode_ptr;
  logic        [  ELEM_W-1:0] elem_base;
  logic                       op_read;
  logic                       issue;

  assign decode_now   = (step_q == EL_DECODE) || (step_q == EL_PAUSE && pause_q == PAUSE_W'(1'b1));
  assign pass_wrap    = (word.code == UC_END) && (pass_q != last_pass_i);
  assign phase_end    = (word.code == UC_END) && (pass_q == last_pass_i);
  assign decode_word  = pass_wrap ? first_word : word;
  assign decode_ptr   = pass_wrap ? '0 : ptr_q;
  assign decode_rlast = (alg_i == ALG_ROM) ? '0 : rlast_table[decode_ptr[UCODE_AW-1:1]];
  assign elem_base    = pass_wrap ? '1 : elem_q;

  assign op_read      = (word.code == UC_READ);
  assign issue        = (step_q == EL_OPS) && !abort_i && (!op_read || read_credit_i);

  always_comb begin
    step_d       = step_q;
    pass_d       = pass_q;
    ptr_d        = ptr_q;
    elem_ptr_d   = elem_ptr_q;
    elem_d       = elem_q;
    rpos_d       = rpos_q;
    rlast_d      = rlast_q;
    order_d      = order_q;
    stepping_d   = stepping_q;
    first_d      = first_q;
    last_elem_d  = last_elem_q;
    pause_d      = pause_q;
    phase_done_o = 1'b0;

    if (abort_i) begin
      step_d = EL_IDLE;
    end else if (phase_start_i) begin
      pass_d = '0;
      ptr_d  = '0;
      elem_d = '1;
      step_d = EL_DECODE;
    end else begin
      unique case (step_q)
        EL_IDLE: begin
        end

        EL_DECODE, EL_PAUSE: begin
          if (!decode_now) begin
            pause_d = pause_q - PAUSE_W'(1'b1);
          end else if (phase_end) begin
            phase_done_o = 1'b1;
            step_d       = EL_IDLE;
          end else begin
            if (pass_wrap) begin
              pass_d = pass_q + BKG_W'(1'b1);
            end
            if (decode_word.code == UC_ELEM) begin
              elem_d     = elem_base + ELEM_W'(1'b1);
              ptr_d      = decode_ptr + UCODE_AW'(1'b1);
              order_d    = decode_word.arg[UC_ARG_DOWN] ? ORDER_DOWN : ORDER_UP;
              stepping_d = decode_word.arg[UC_ARG_FAST_ROW] ? STEP_FAST_ROW : STEP_FAST_COL;
              if (!decode_word.arg[UC_ARG_PAUSE]) begin
                elem_ptr_d  = decode_ptr + UCODE_AW'(1'b1);
                first_d     = 1'b1;
                rpos_d      = '0;
                rlast_d     = decode_rlast;
                last_elem_d = (decode_ptr == last_elem_ptr);
                step_d      = EL_OPS;
              end else if (pause_len_i == '0) begin
                step_d = EL_DECODE;
              end else begin
                pause_d = pause_len_i;
                step_d  = EL_PAUSE;
              end
            end else begin
              // Program of END only: one idle cycle per background
              elem_d = elem_base;
              ptr_d  = '0;
              step_d = EL_DECODE;
            end
          end
        end

        EL_OPS: begin
          if (issue) begin
            first_d = 1'b0;
            if (next_op) begin
              ptr_d  = ptr_q + UCODE_AW'(1'b1);
              rpos_d = rpos_q + RPOS_W'(op_read);
            end else if (addr_last_i) begin
              ptr_d  = ptr_q + UCODE_AW'(1'b1);
              step_d = EL_DECODE;
            end else begin
              ptr_d  = elem_ptr_q;
              rpos_d = '0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= EL_IDLE;
      pass_q      <= '0;
      ptr_q       <= '0;
      elem_ptr_q  <= '0;
      elem_q      <= '0;
      rpos_q      <= '0;
      rlast_q     <= '0;
      order_q     <= ORDER_UP;
      stepping_q  <= STEP_FAST_COL;
      first_q     <= 1'b0;
      last_elem_q <= 1'b0;
      pause_q     <= '0;
    end else begin
      step_q      <= step_d;
      pass_q      <= pass_d;
      ptr_q       <= ptr_d;
      elem_ptr_q  <= elem_ptr_d;
      elem_q      <= elem_d;
      rpos_q      <= rpos_d;
      rlast_q     <= rlast_d;
      order_q     <= order_d;
      stepping_q  <= stepping_d;
      first_q     <= first_d;
      last_elem_q <= last_elem_d;
      pause_q     <= pause_d;
    end
  end

  // The address generator's last flag follows only the registered fields and
  // first, so it never loops back through the operation kind.
  always_comb begin
    op_o.kind      = issue ? (op_read ? OP_READ : OP_WRITE) : OP_NONE;
    op_o.pol       = word.arg[UC_ARG_POL];
    op_o.bkg       = pass_q;
    op_o.run       = run_i;
    op_o.elem      = elem_q;
    op_o.rpos      = rpos_q;
    op_o.rlast     = rlast_q;
    op_o.order     = order_q;
    op_o.step      = stepping_q;
    op_o.first     = issue && first_q;
    op_o.adv       = issue && !next_op;
    op_o.last_elem = issue && last_elem_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_ASSERT(a_check_on_store, check_run_i |-> alg_i == ALG_STORE, clk_i, rst_ni)
  `CM_ASSERT(a_no_write_in_check, check_run_i |-> !ucode_we_i, clk_i, rst_ni)
  `CM_ASSERT(a_no_landing_in_check, check_run_i |-> !write_q, clk_i, rst_ni)
  `CM_ASSERT(a_check_idle_step, check_run_i |-> step_q == EL_IDLE, clk_i, rst_ni)
  `CM_ASSERT(a_op_count_bound, op_count_q <= RCNT_W'(MAX_OPS), clk_i, rst_ni)
  `CM_ASSERT(a_single_cause, $onehot0(check_err_o), clk_i, rst_ni)
  `CM_ASSERT(a_op_word, step_q == EL_OPS |-> word.code inside {UC_READ, UC_WRITE}, clk_i, rst_ni)
  `CM_ASSERT(a_decode_word, decode_now && !phase_end |-> decode_word.code inside {UC_ELEM, UC_END},
             clk_i, rst_ni)
  `CM_ASSERT(a_op_idle_flags, op_o.kind == OP_NONE |-> !op_o.first && !op_o.adv && !op_o.last_elem,
             clk_i, rst_ni)
  `CM_ASSERT(a_read_credit, op_o.kind == OP_READ |-> read_credit_i, clk_i, rst_ni)
  `CM_ASSERT(a_start_when_idle, phase_start_i |-> step_q == EL_IDLE, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_op_known, op_o, clk_i, rst_ni)

  `CM_COVER(c_credit_hold, step_q == EL_OPS && op_read && !read_credit_i, clk_i, rst_ni)
  `CM_COVER(c_pause, step_q == EL_PAUSE, clk_i, rst_ni)
  `CM_COVER(
      c_pause_chain,
      step_q == EL_PAUSE && decode_now && decode_word.code == UC_ELEM && decode_word.arg[UC_ARG_PAUSE],
      clk_i, rst_ni)
  `CM_COVER(c_abort_pause, abort_i && step_q == EL_PAUSE, clk_i, rst_ni)

endmodule
