// =============================================================================
// cm_mbist_seq.sv : memory loop, test phases and run status
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_seq
  import cm_mbist_pkg::*;
#(
    parameter cm_mem_table_t MEM_TABLE = cm_mbist_chip_pkg::CHIP_MEM_TABLE
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset alongside the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Run control and status
    input  logic                      start_i,
    input  logic                      abort_i,
    input  cm_cfg_t                   cfg_i,
    output cm_status_t                status_o,
    output cm_result_e [NUM_MEMS-1:0] result_o,

    // Microcode store
    input  logic                       ucode_we_i,
    input  logic        [UCODE_AW-1:0] ucode_addr_i,
    input  cm_uc_word_t                ucode_wdata_i,
    output cm_uc_word_t                ucode_rdata_o,

    // Memory under test
    output logic         [MEM_ID_W-1:0] mem_id_o,
    output cm_mem_cfg_t                 mem_cfg_o,
    output cm_cfg_t                     run_cfg_o,
    output cm_tbus_sel_t                sel_o,

    // Operations
    output cm_seq_op_t                  op_o,
    input  logic                        addr_last_i,
    input  logic                        read_credit_i,
    output logic       [INFLIGHT_W-1:0] inflight_o,
    input  logic                        read_retire_i,
    input  logic                        cmp_fail_i,
    input  cm_run_e                     cmp_run_i,
    input  logic                        pipe_busy_i,
    input  logic                        bus_busy_i,

    // Repair load
    output logic       rload_o,
    output cm_repair_t rload_value_o,

    // Analyzer and repair unit
    output logic            mem_start_o,
    output logic            analyze_o,
    input  logic            analyze_done_i,
    // The repair unit reads the other fields of the analyzer result
    /* verilator lint_off UNUSEDSIGNAL */
    input  cm_bira_result_t bira_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cm_repair_t      repair_value_i,
    output logic            sig_offer_o,
    output cm_result_e      sig_status_o,
    input  logic            sig_done_i,

    // Fuse controller
    input  logic                      fuse_valid_i,
    output logic                      fuse_ready_o,
    input  logic       [MEM_ID_W-1:0] fuse_mem_i,
    input  cm_repair_t                fuse_repair_i
);

  // ===========================================================================
  // Memory table constants
  // ===========================================================================
  function automatic logic [NUM_MEMS-1:0] present_mask(cm_mem_table_t mem_table);
    logic [NUM_MEMS-1:0] mask;
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      mask[i] = mem_table[i].present;
    end
    return mask;
  endfunction

  function automatic logic [NUM_MEMS-1:0][BKG_W-1:0] last_pass_table(cm_mem_table_t mem_table);
    logic [NUM_MEMS-1:0][BKG_W-1:0] last_pass;
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      last_pass[i] = mem_table[i].present ? BKG_W'(num_backgrounds(mem_table[i].width) - 1) : '0;
    end
    return last_pass;
  endfunction

  localparam logic [NUM_MEMS-1:0] PRESENT = present_mask(MEM_TABLE);
  localparam logic [NUM_MEMS-1:0][BKG_W-1:0] LAST_PASS = last_pass_table(MEM_TABLE);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [3:0] {
    ST_IDLE        = 4'd0,
    ST_FUSE_SELECT = 4'd1,
    ST_FUSE_LOAD   = 4'd2,
    ST_CHECK       = 4'd3,
    ST_SELECT      = 4'd4,
    ST_RUN         = 4'd5,
    ST_DRAIN       = 4'd6,
    ST_ANALYZE     = 4'd7,
    ST_REPAIR      = 4'd8,
    ST_REPAIR_GAP  = 4'd9,
    ST_SIGNATURE   = 4'd10,
    ST_RELEASE     = 4'd11,
    ST_ABORT       = 4'd12
  } state_e;

  function automatic cm_override_e run_override(cm_run_e run);
    unique case (run)
      RUN_MAIN:    return OVR_NONE;
      RUN_SPARE_A: return OVR_SPARE_A;
      RUN_SPARE_B: return OVR_SPARE_B;
      RUN_VERIFY:  return OVR_FUNC;
    endcase
  endfunction

  function automatic cm_phase_e run_phase(cm_run_e run);
    unique case (run)
      RUN_MAIN:    return PH_MAIN;
      RUN_SPARE_A: return PH_SPARE_A;
      RUN_SPARE_B: return PH_SPARE_B;
      RUN_VERIFY:  return PH_VERIFY;
    endcase
  endfunction

  function automatic state_e run_entry(cm_alg_e alg);
    return (alg == ALG_STORE) ? ST_CHECK : ST_SELECT;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  state_e                        state_q;
  state_e                        state_d;
  logic                          busy_q;
  logic                          busy_d;
  logic                          done_q;
  logic                          done_d;
  logic                          go_q;
  logic                          go_d;
  logic                          aborted_q;
  logic                          aborted_d;
  logic         [     ERR_W-1:0] err_q;
  logic         [     ERR_W-1:0] err_d;
  cm_result_e   [  NUM_MEMS-1:0] result_q;
  cm_result_e   [  NUM_MEMS-1:0] result_d;
  cm_cfg_t                       run_cfg_q;
  cm_cfg_t                       run_cfg_d;
  logic         [  NUM_MEMS-1:0] todo_q;
  logic         [  NUM_MEMS-1:0] todo_d;
  logic                          tested_q;
  logic                          tested_d;
  logic                          any_fail_q;
  logic                          any_fail_d;
  logic                          start_pending_q;
  logic                          start_pending_d;
  logic                          abort_pending_q;
  logic                          abort_pending_d;
  logic                          request_sent_q;
  logic                          request_sent_d;
  logic                          fuse_ready_q;
  cm_repair_t                    fuse_value_q;
  cm_repair_t                    fuse_value_d;

  // Memory under test
  logic         [  MEM_ID_W-1:0] mem_q;
  logic         [  MEM_ID_W-1:0] mem_d;
  cm_mem_cfg_t                   mem_cfg_q;
  cm_mem_cfg_t                   mem_cfg_d;
  logic         [     BKG_W-1:0] last_pass_q;
  logic         [     BKG_W-1:0] last_pass_d;
  cm_tbus_sel_t                  sel_q;
  cm_tbus_sel_t                  sel_d;
  cm_run_e                       run_q;
  cm_run_e                       run_d;
  logic                          mem_start_q;
  logic                          mem_start_d;
  logic                          main_fail_q;
  logic                          main_fail_d;
  logic                          verify_fail_q;
  logic                          verify_fail_d;
  cm_result_e                    mem_result_q;
  cm_result_e                    mem_result_d;

  // Issue history
  logic         [INFLIGHT_W-1:0] inflight_q;
  logic         [INFLIGHT_W-1:0] inflight_d;
  logic                          op_q1;
  logic                          op_q2;
  logic                          rload_q1;

  // ===========================================================================
  // Program and element stepping
  // ===========================================================================
  logic                          check_run;
  logic                          check_done;
  logic         [     ERR_W-1:0] check_err;
  logic                          phase_begin;
  cm_run_e                       phase_run;
  logic                          phase_done;

  assign check_run = (state_q == ST_CHECK);

  // The register port refuses store writes while busy; the gate keeps the
  // checked program fixed even so.
  cm_mbist_seq_prog u_prog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alg_i        (run_cfg_q.alg),
      .pause_len_i  (run_cfg_q.pause_len),
      .ucode_we_i   (ucode_we_i && !busy_q),
      .ucode_addr_i (ucode_addr_i),
      .ucode_wdata_i(ucode_wdata_i),
      .ucode_rdata_o(ucode_rdata_o),
      .check_run_i  (check_run),
      .check_done_o (check_done),
      .check_err_o  (check_err),
      .phase_start_i(phase_begin),
      .run_i        (run_q),
      .last_pass_i  (last_pass_q),
      .abort_i      (abort_i),
      .read_credit_i(read_credit_i),
      .addr_last_i  (addr_last_i),
      .op_o         (op_o),
      .phase_done_o (phase_done)
  );

  // ===========================================================================
  // Next memory
  // ===========================================================================
  logic [MEM_ID_W-1:0] next_mem;

  always_comb begin
    next_mem = '0;
    for (int unsigned i = NUM_MEMS; i > 0; i--) begin
      if (todo_q[i-1]) begin
        next_mem = MEM_ID_W'(i - 1);
      end
    end
  end

  // ===========================================================================
  // Drain
  // ===========================================================================
  // Two quiet cycles cover the operation still in the address generator
  // register, which the bus master does not see yet.
  logic op_issued;
  logic drain_ok;
  logic abort_drain_ok;

  assign op_issued = (op_o.kind != OP_NONE);
  assign drain_ok = !op_q1 && !op_q2 && !rload_q1 && !pipe_busy_i && (inflight_q == '0);

  // An abort waits only for the bus and the comparator. The analyzer and the
  // CAM drop their state for the next memory, so their work left after an
  // abort must not stretch the abort bound.
  assign abort_drain_ok = !op_q1 && !op_q2 && !rload_q1 && !bus_busy_i && (inflight_q == '0);

  // ===========================================================================
  // Control
  // ===========================================================================
  logic start_accept;
  logic abort_now;
  logic fuse_state;

  assign start_accept = start_i && !busy_q;
  assign fuse_state   = (state_q == ST_FUSE_SELECT) || (state_q == ST_FUSE_LOAD);
  assign abort_now    = abort_i && busy_q && (state_q != ST_ABORT);

  always_comb begin
    state_d         = state_q;
    busy_d          = busy_q;
    done_d          = done_q;
    go_d            = go_q;
    aborted_d       = aborted_q;
    err_d           = err_q;
    result_d        = result_q;
    run_cfg_d       = run_cfg_q;
    todo_d          = todo_q;
    tested_d        = tested_q;
    any_fail_d      = any_fail_q;
    start_pending_d = start_pending_q;
    abort_pending_d = abort_pending_q;
    request_sent_d  = request_sent_q;
    fuse_value_d    = fuse_value_q;
    mem_d           = mem_q;
    mem_cfg_d       = mem_cfg_q;
    last_pass_d     = last_pass_q;
    sel_d           = sel_q;
    run_d           = run_q;
    mem_start_d     = 1'b0;
    main_fail_d     = main_fail_q || (cmp_fail_i && cmp_run_i == RUN_MAIN);
    verify_fail_d   = verify_fail_q || (cmp_fail_i && cmp_run_i == RUN_VERIFY);
    mem_result_d    = mem_result_q;
    phase_begin     = 1'b0;
    phase_run       = RUN_MAIN;
    rload_o         = 1'b0;
    analyze_o       = 1'b0;
    sig_offer_o     = 1'b0;

    // Start
    if (start_accept) begin
      busy_d     = 1'b1;
      done_d     = 1'b0;
      go_d       = 1'b0;
      aborted_d  = 1'b0;
      err_d      = '0;
      run_cfg_d  = cfg_i;
      todo_d     = cfg_i.mem_en & PRESENT;
      tested_d   = 1'b0;
      any_fail_d = 1'b0;
      mem_d      = '0;
      for (int unsigned i = 0; i < NUM_MEMS; i++) begin
        result_d[i] = RES_UNTESTED;
      end
    end

    // A memory whose signature has left for the fuse controller, at the abort
    // edge or before, keeps the result that the signature carries
    if (abort_now && !fuse_state) begin
      state_d = ST_ABORT;
      if (((state_q == ST_SIGNATURE) && sig_done_i) || (state_q == ST_RELEASE)) begin
        result_d[mem_q] = mem_result_q;
      end
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (fuse_valid_i && fuse_ready_q) begin
            fuse_value_d    = fuse_repair_i;
            sel_d           = '{test_en: 1'b0, mem_id: fuse_mem_i, ovr: OVR_NONE};
            start_pending_d = start_accept;
            state_d         = ST_FUSE_SELECT;
          end else if (start_accept) begin
            state_d = run_entry(cfg_i.alg);
          end
        end

        // Repair load from the fuse port; a start meeting it waits behind it
        ST_FUSE_SELECT: begin
          if (start_accept) begin
            start_pending_d = 1'b1;
          end
          if (abort_now) begin
            abort_pending_d = 1'b1;
          end
          state_d = ST_FUSE_LOAD;
        end

        ST_FUSE_LOAD: begin
          rload_o         = 1'b1;
          start_pending_d = 1'b0;
          abort_pending_d = 1'b0;
          if (abort_pending_q || abort_now) begin
            state_d = ST_ABORT;
          end else if (start_pending_q || start_accept) begin
            state_d = run_entry(run_cfg_d.alg);
          end else begin
            state_d = ST_IDLE;
          end
        end

        ST_CHECK: begin
          if (check_done) begin
            if (check_err != '0) begin
              err_d   = check_err;
              busy_d  = 1'b0;
              done_d  = 1'b1;
              state_d = ST_IDLE;
            end else begin
              state_d = ST_SELECT;
            end
          end
        end

        ST_SELECT: begin
          if (todo_q == '0) begin
            busy_d  = 1'b0;
            done_d  = 1'b1;
            go_d    = tested_q && !any_fail_q;
            state_d = ST_IDLE;
            if (!tested_q) begin
              err_d[ERR_NO_MEMORY] = 1'b1;
            end
          end else begin
            mem_d         = next_mem;
            mem_cfg_d     = MEM_TABLE[next_mem];
            last_pass_d   = LAST_PASS[next_mem];
            tested_d      = 1'b1;
            mem_start_d   = 1'b1;
            main_fail_d   = 1'b0;
            verify_fail_d = 1'b0;
            phase_begin   = 1'b1;
            phase_run     = RUN_MAIN;
          end
        end

        ST_RUN: begin
          if (phase_done) begin
            state_d = ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (drain_ok) begin
            unique case (run_q)
              RUN_MAIN: begin
                if (main_fail_q && (run_cfg_q.repair_en || run_cfg_q.spare_en)) begin
                  phase_begin = 1'b1;
                  phase_run   = RUN_SPARE_A;
                end else begin
                  mem_result_d = main_fail_q ? RES_FAIL : RES_PASS;
                  state_d      = ST_RELEASE;
                end
              end
              RUN_SPARE_A: begin
                phase_begin = 1'b1;
                phase_run   = RUN_SPARE_B;
              end
              RUN_SPARE_B: begin
                state_d = ST_ANALYZE;
              end
              RUN_VERIFY: begin
                mem_result_d = verify_fail_q ? RES_FAIL : RES_REPAIRED;
                state_d      = ST_SIGNATURE;
              end
            endcase
          end
        end

        ST_ANALYZE: begin
          analyze_o      = !request_sent_q;
          request_sent_d = 1'b1;
          if (analyze_done_i) begin
            request_sent_d = 1'b0;
            if (run_cfg_q.repair_en && bira_result_i.repairable) begin
              state_d = ST_REPAIR;
            end else begin
              mem_result_d = RES_FAIL;
              state_d      = run_cfg_q.repair_en ? ST_SIGNATURE : ST_RELEASE;
            end
          end
        end

        ST_REPAIR: begin
          rload_o = 1'b1;
          state_d = ST_REPAIR_GAP;
        end

        // The selection holds for one cycle after the load
        ST_REPAIR_GAP: begin
          phase_begin = 1'b1;
          phase_run   = RUN_VERIFY;
        end

        ST_SIGNATURE: begin
          sig_offer_o    = !request_sent_q;
          request_sent_d = 1'b1;
          if (sig_done_i) begin
            request_sent_d = 1'b0;
            state_d        = ST_RELEASE;
          end
        end

        ST_RELEASE: begin
          sel_d           = '{test_en: 1'b0, mem_id: mem_q, ovr: OVR_NONE};
          result_d[mem_q] = mem_result_q;
          todo_d[mem_q]   = 1'b0;
          any_fail_d      = any_fail_q || (mem_result_q == RES_FAIL);
          state_d         = ST_SELECT;
        end

        // The selection is released one cycle ahead of done, as at a normal
        // end, so the collars are functional when done is seen.
        ST_ABORT: begin
          request_sent_d = 1'b0;
          if (abort_drain_ok && sel_q.test_en) begin
            sel_d = '{test_en: 1'b0, mem_id: sel_q.mem_id, ovr: OVR_NONE};
          end else if (abort_drain_ok) begin
            busy_d    = 1'b0;
            done_d    = 1'b1;
            go_d      = 1'b0;
            aborted_d = 1'b1;
            state_d   = ST_IDLE;
          end
        end

        default: begin
          state_d = ST_IDLE;
        end
      endcase
    end

    // Phase start: selection now, first element decoded in the next cycle
    if (phase_begin) begin
      sel_d   = '{test_en: 1'b1, mem_id: mem_d, ovr: run_override(phase_run)};
      run_d   = phase_run;
      state_d = ST_RUN;
    end
  end

  assign inflight_d = inflight_q + INFLIGHT_W'(op_o.kind == OP_READ) - INFLIGHT_W'(read_retire_i);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      busy_q          <= 1'b0;
      done_q          <= 1'b0;
      go_q            <= 1'b0;
      aborted_q       <= 1'b0;
      err_q           <= '0;
      result_q        <= '0;
      todo_q          <= '0;
      tested_q        <= 1'b0;
      any_fail_q      <= 1'b0;
      start_pending_q <= 1'b0;
      abort_pending_q <= 1'b0;
      request_sent_q  <= 1'b0;
      fuse_ready_q    <= 1'b1;
      sel_q           <= '0;
      run_q           <= RUN_MAIN;
      mem_start_q     <= 1'b0;
      main_fail_q     <= 1'b0;
      verify_fail_q   <= 1'b0;
      mem_result_q    <= RES_UNTESTED;
      inflight_q      <= '0;
      op_q1           <= 1'b0;
      op_q2           <= 1'b0;
      rload_q1        <= 1'b0;
    end else begin
      state_q         <= state_d;
      busy_q          <= busy_d;
      done_q          <= done_d;
      go_q            <= go_d;
      aborted_q       <= aborted_d;
      err_q           <= err_d;
      result_q        <= result_d;
      todo_q          <= todo_d;
      tested_q        <= tested_d;
      any_fail_q      <= any_fail_d;
      start_pending_q <= start_pending_d;
      abort_pending_q <= abort_pending_d;
      request_sent_q  <= request_sent_d;
      fuse_ready_q    <= (state_d == ST_IDLE) && !busy_d;
      sel_q           <= sel_d;
      run_q           <= run_d;
      mem_start_q     <= mem_start_d;
      main_fail_q     <= main_fail_d;
      verify_fail_q   <= verify_fail_d;
      mem_result_q    <= mem_result_d;
      inflight_q      <= inflight_d;
      op_q1           <= op_issued;
      op_q2           <= op_q1;
      rload_q1        <= rload_o;
    end
  end

  // Loaded registers, each group behind its own clock gate. The enables
  // repeat the conditions under which the control block above loads them.
  // Every clock gate also opens in reset, because a simulator applies a reset
  // that is low from time zero only at a clock edge.
  logic state_step;
  logic cfg_load;
  logic fuse_load;
  logic mem_load;

  assign state_step = !(abort_now && !fuse_state);
  assign cfg_load   = start_accept;
  assign fuse_load  = state_step && (state_q == ST_IDLE) && fuse_valid_i && fuse_ready_q;
  assign mem_load   = start_accept || (state_step && (state_q == ST_SELECT) && (todo_q != '0));

  cm_gated_reg #(
      .WIDTH($bits(cm_cfg_t))
  ) u_cfg_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (cfg_load || !rst_ni),
      .d_i   (run_cfg_d),
      .q_o   (run_cfg_q)
  );

  cm_gated_reg #(
      .WIDTH($bits(cm_repair_t))
  ) u_fuse_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (fuse_load || !rst_ni),
      .d_i   (fuse_value_d),
      .q_o   (fuse_value_q)
  );

  cm_gated_reg #(
      .WIDTH($bits(mem_q) + $bits(mem_cfg_q) + $bits(last_pass_q))
  ) u_mem_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (mem_load || !rst_ni),
      .d_i   ({mem_d, mem_cfg_d, last_pass_d}),
      .q_o   ({mem_q, mem_cfg_q, last_pass_q})
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  cm_phase_e phase;

  always_comb begin
    case (state_q)
      ST_IDLE, ST_FUSE_SELECT, ST_FUSE_LOAD:  phase = PH_IDLE;
      ST_CHECK:                               phase = PH_CHECK;
      ST_SELECT:                              phase = (todo_q == '0) ? PH_RELEASE : PH_SELECT;
      ST_RUN, ST_DRAIN:                       phase = run_phase(run_q);
      ST_ANALYZE:                             phase = PH_ANALYZE;
      ST_REPAIR, ST_REPAIR_GAP, ST_SIGNATURE: phase = PH_REPAIR;
      ST_RELEASE, ST_ABORT:                   phase = PH_RELEASE;
      default:                                phase = PH_IDLE;
    endcase
  end

  always_comb begin
    status_o.err     = err_q;
    status_o.phase   = phase;
    status_o.cur_mem = (state_q == ST_SELECT && todo_q != '0) ? next_mem : mem_q;
    status_o.aborted = aborted_q;
    status_o.go      = go_q;
    status_o.done    = done_q;
    status_o.busy    = busy_q;
  end

  assign result_o      = result_q;
  assign mem_id_o      = mem_q;
  assign mem_cfg_o     = mem_cfg_q;
  assign run_cfg_o     = run_cfg_q;
  assign sel_o         = sel_q;
  assign inflight_o    = inflight_q;
  assign mem_start_o   = mem_start_q;
  assign sig_status_o  = mem_result_q;
  assign fuse_ready_o  = fuse_ready_q;
  assign rload_value_o = (state_q == ST_FUSE_LOAD) ? fuse_value_q : repair_value_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // One idle bus cycle on each side of every selection change: the selection
  // holds for two cycles after an operation and one after a repair load.
  `CM_ASSERT(a_sel_after_op, $changed(sel_o) |-> !op_q1 && !op_q2, clk_i, rst_ni)
  `CM_ASSERT(a_sel_at_rload, rload_o |-> $stable(sel_o), clk_i, rst_ni)
  `CM_ASSERT(a_sel_after_rload, rload_o |=> $stable(sel_o), clk_i, rst_ni)
  `CM_ASSERT(a_sel_no_inflight, $changed(sel_o) |-> inflight_q == '0, clk_i, rst_ni)
  `CM_ASSERT(a_op_test_en, op_issued |-> sel_o.test_en && state_q == ST_RUN, clk_i, rst_ni)
  `CM_ASSERT(a_op_run, op_issued |-> op_o.run == run_q && sel_o.ovr == run_override(run_q), clk_i,
             rst_ni)
  `CM_ASSERT(a_rload_pipe_empty, rload_o |-> !op_q1 && !op_issued, clk_i, rst_ni)
  `CM_ASSERT(a_inflight_bound, inflight_q <= INFLIGHT_W'(MAX_INFLIGHT), clk_i, rst_ni)
  `CM_ASSERT(a_retire_in_flight, read_retire_i |-> inflight_q != '0, clk_i, rst_ni)
  `CM_ASSERT(a_fuse_load, fuse_valid_i && fuse_ready_o |=> ##1 rload_o, clk_i, rst_ni)
  `CM_ASSERT(a_fuse_ready_idle, fuse_ready_o |-> !busy_q && state_q == ST_IDLE, clk_i, rst_ni)
  `CM_ASSERT(a_done_not_busy, !(done_q && busy_q), clk_i, rst_ni)
  `CM_ASSERT(a_go_done, go_q |-> done_q, clk_i, rst_ni)
  `CM_ASSERT(a_cfg_hold, !cfg_load |-> run_cfg_d == run_cfg_q, clk_i, rst_ni)
  `CM_ASSERT(a_fuse_hold, !fuse_load |-> fuse_value_d == fuse_value_q, clk_i, rst_ni)
  `CM_ASSERT(a_mem_hold,
             !mem_load |-> mem_d == mem_q && mem_cfg_d == mem_cfg_q && last_pass_d == last_pass_q,
             clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_sel_known, sel_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_rload_known, rload_o, clk_i, rst_ni)

  `CM_COVER(c_fuse_meets_start, fuse_valid_i && fuse_ready_o && start_i, clk_i, rst_ni)
  `CM_COVER(c_abort_check, abort_now && phase == PH_CHECK, clk_i, rst_ni)
  `CM_COVER(c_abort_main, abort_now && phase == PH_MAIN, clk_i, rst_ni)
  `CM_COVER(c_abort_spare_a, abort_now && phase == PH_SPARE_A, clk_i, rst_ni)
  `CM_COVER(c_abort_spare_b, abort_now && phase == PH_SPARE_B, clk_i, rst_ni)
  `CM_COVER(c_abort_analyze, abort_now && phase == PH_ANALYZE, clk_i, rst_ni)
  `CM_COVER(c_abort_repair, abort_now && phase == PH_REPAIR, clk_i, rst_ni)
  `CM_COVER(c_abort_verify, abort_now && phase == PH_VERIFY, clk_i, rst_ni)
  `CM_COVER(c_abort_release, abort_now && phase == PH_RELEASE, clk_i, rst_ni)

endmodule
