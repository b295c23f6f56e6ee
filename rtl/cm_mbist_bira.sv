// =============================================================================
// cm_mbist_bira.sv : built-in redundancy analyzer
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_bira
  import cm_mbist_pkg::*;
(
    input logic        clk_i,
    // Assertions sample the reset in disable iff, the flops use it asynchronously
    // verilator lint_off SYNCASYNCNET
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        mem_start_i,
    input cm_mem_cfg_t mem_cfg_i,

    // Fail summaries and read credit
    input  cm_fsum_t                  fsum_i,
    input  logic     [INFLIGHT_W-1:0] inflight_i,
    output logic                      credit_o,

    // Analysis
    input  logic            analyze_i,
    output logic            done_o,
    output cm_bira_result_t result_o,
    output logic            busy_o
);

  // The head register counts as one of the DEPTH queue entries
  localparam int unsigned DEPTH = MAX_INFLIGHT + 1;
  localparam int unsigned FILE_DEPTH = DEPTH - 1;
  localparam int unsigned PTR_W = $clog2(FILE_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = (LEVEL_W > INFLIGHT_W ? LEVEL_W : INFLIGHT_W) + 1;

  typedef enum logic [1:0] {
    AN_IDLE   = 2'd0,
    AN_SETTLE = 2'd1,
    AN_WALK   = 2'd2,
    AN_DONE   = 2'd3
  } an_state_e;

  // ===========================================================================
  // Summary queue
  // ===========================================================================
  // Main-pass summaries only. Spare-pass summaries update the spare records at
  // once and never wait, because those records share nothing with the store.
  // The head is a register so that the store comparators start from flops.
  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [1:0]           count;
    logic [1:0][IO_W-1:0] io;
  } entry_t;

  logic                 push;
  logic                 pop;
  logic                 advance;
  logic   [  PTR_W-1:0] wr_ptr_q;
  logic   [  PTR_W-1:0] rd_ptr_q;
  logic   [LEVEL_W-1:0] level_q;
  logic   [LEVEL_W-1:0] filed;
  logic                 head_valid_q;
  entry_t               entry_in;
  entry_t               file_head;
  entry_t               head_q;
  logic                 head_ready;
  logic                 head_clk;

  assign push    = fsum_i.valid && (fsum_i.run == RUN_MAIN) && !mem_start_i;
  assign pop     = head_valid_q && head_ready && !mem_start_i;
  assign filed   = level_q - LEVEL_W'(head_valid_q);
  assign advance = (filed != '0) && (!head_valid_q || pop) && !mem_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      level_q      <= '0;
      head_valid_q <= 1'b0;
    end else if (mem_start_i) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      level_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(FILE_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (advance) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(FILE_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      level_q      <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
      head_valid_q <= advance || (head_valid_q && !pop);
    end
  end

  assign entry_in.row   = fsum_i.prow;
  assign entry_in.count = fsum_i.count;
  assign entry_in.io    = {fsum_i.pos1[IO_W-1:0], fsum_i.pos0[IO_W-1:0]};

  cm_rf_1r1w #(
      .DEPTH(FILE_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .we_i     (push),
      .waddr_i  (wr_ptr_q),
      .wdata_i  (entry_in),
      .re_i     (advance),
      .raddr_i  (rd_ptr_q),
      .rdata_o  (file_head),
      .wdata_q_o()
  );

  cm_clk_gate u_head_clk_gate (
      .clk_i    (clk_i),
      .en_i     (advance),
      .test_en_i(1'b0),
      .clk_o    (head_clk)
  );

  always_ff @(posedge head_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= file_head;
    end
  end

  // A read issues only while its summary is sure to find room
  assign credit_o = (SUM_W'(level_q) + SUM_W'(inflight_i)) < SUM_W'(DEPTH);

  // ===========================================================================
  // Spare records
  // ===========================================================================
  logic                               spare_sum;
  logic [1:0][PCOL_W-1:0]             spare_pos;
  logic [1:0]                         pos_valid;
  logic [1:0]                         pos_on_col;
  logic [1:0]                         pos_col;
  logic [1:0][PCOL_W-1:0]             pos_code;
  logic [1:0][       1:0]             row_rec_v_q;
  logic [1:0][       1:0]             row_rec_v_d;
  logic [1:0][       1:0][PCOL_W-1:0] row_rec_pos_q;
  logic [1:0][       1:0][PCOL_W-1:0] row_rec_pos_new;
  logic [1:0][       1:0]             row_rec_pos_we;
  logic [1:0]                         row_rec_ovf_q;
  logic [1:0]                         row_rec_ovf_d;
  logic [1:0][       1:0]             col_rec_v_q;
  logic [1:0][       1:0]             col_rec_v_d;
  logic [1:0][       1:0][ ROW_W-1:0] col_rec_row_q;
  logic [1:0][       1:0]             col_rec_row_we;
  logic [1:0]                         col_rec_ovf_q;
  logic [1:0]                         col_rec_ovf_d;

  assign spare_sum = fsum_i.valid && ((fsum_i.run == RUN_SPARE_A) || (fsum_i.run == RUN_SPARE_B));
  assign spare_pos[0] = fsum_i.pos0;
  assign spare_pos[1] = fsum_i.pos1;

  // Positions W and W+1 are the spare columns. A spare row keeps them as
  // bit 8 set and bit 0 the spare column, so no later step needs W.
  always_comb begin
    for (int unsigned m = 0; m < 2; m++) begin
      pos_valid[m]  = fsum_i.count > 2'(m);
      pos_on_col[m] = spare_pos[m] >= mem_cfg_i.width;
      pos_col[m]    = spare_pos[m] != mem_cfg_i.width;
      pos_code[m]   = pos_on_col[m] ? {1'b1, 7'd0, pos_col[m]} : {1'b0, spare_pos[m][IO_W-1:0]};
    end
  end

  // Slots fill in order, so a record holds no position, the first, or both
  always_comb begin
    logic [1:0] hit;
    logic [1:0] fresh;
    logic       add;
    logic       known;

    row_rec_v_d     = row_rec_v_q;
    row_rec_pos_new = '0;
    row_rec_pos_we  = '0;
    row_rec_ovf_d   = row_rec_ovf_q;
    col_rec_v_d     = col_rec_v_q;
    col_rec_row_we  = '0;
    col_rec_ovf_d   = col_rec_ovf_q;

    // Spare row keeps failing physical columns
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        hit[m]   = (row_rec_v_q[j][0] && (row_rec_pos_q[j][0] == pos_code[m])) ||
                   (row_rec_v_q[j][1] && (row_rec_pos_q[j][1] == pos_code[m]));
        fresh[m] = pos_valid[m] && !hit[m];
      end
      row_rec_pos_new[j][0] = fresh[0] ? pos_code[0] : pos_code[1];
      row_rec_pos_new[j][1] = (!row_rec_v_q[j][0] || !fresh[0]) ? pos_code[1] : pos_code[0];
      if (spare_sum && fsum_i.spare_row && (fsum_i.spare_idx == 1'(j))) begin
        if (fsum_i.count == 2'd3) begin
          row_rec_ovf_d[j] = 1'b1;
        end else if (!row_rec_v_q[j][0]) begin
          row_rec_v_d[j]    = {fresh[0] && fresh[1], fresh[0] || fresh[1]};
          row_rec_pos_we[j] = 2'b11;
        end else if (!row_rec_v_q[j][1]) begin
          row_rec_v_d[j][1]    = fresh[0] || fresh[1];
          row_rec_pos_we[j][1] = 1'b1;
          row_rec_ovf_d[j]     = row_rec_ovf_q[j] || (fresh[0] && fresh[1]);
        end else begin
          row_rec_ovf_d[j] = row_rec_ovf_q[j] || fresh[0] || fresh[1];
        end
      end
    end

    // Spare column keeps failing physical rows. A crossing with a spare row
    // belongs to that spare row alone, so spare-row summaries never add here.
    for (int unsigned k = 0; k < 2; k++) begin
      add   = spare_sum && !fsum_i.spare_row &&
              ((pos_valid[0] && pos_on_col[0] && (pos_col[0] == 1'(k))) ||
               (pos_valid[1] && pos_on_col[1] && (pos_col[1] == 1'(k))));
      known = (col_rec_v_q[k][0] && (col_rec_row_q[k][0] == fsum_i.prow)) ||
              (col_rec_v_q[k][1] && (col_rec_row_q[k][1] == fsum_i.prow));
      if (add && !known) begin
        if (!col_rec_v_q[k][0]) begin
          col_rec_v_d[k][0]    = 1'b1;
          col_rec_row_we[k][0] = 1'b1;
        end else if (!col_rec_v_q[k][1]) begin
          col_rec_v_d[k][1]    = 1'b1;
          col_rec_row_we[k][1] = 1'b1;
        end else begin
          col_rec_ovf_d[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_rec_v_q   <= '0;
      row_rec_ovf_q <= '0;
      col_rec_v_q   <= '0;
      col_rec_ovf_q <= '0;
    end else if (mem_start_i) begin
      row_rec_v_q   <= '0;
      row_rec_ovf_q <= '0;
      col_rec_v_q   <= '0;
      col_rec_ovf_q <= '0;
    end else begin
      row_rec_v_q   <= row_rec_v_d;
      row_rec_ovf_q <= row_rec_ovf_d;
      col_rec_v_q   <= col_rec_v_d;
      col_rec_ovf_q <= col_rec_ovf_d;
    end
  end

  // Recorded positions load once per record slot, behind clock gates
  for (genvar j = 0; j < 2; j++) begin : g_spare
    for (genvar s = 0; s < 2; s++) begin : g_slot
      logic              row_clk;
      logic              col_clk;
      logic [PCOL_W-1:0] pos_q;
      logic [ ROW_W-1:0] row_q;

      cm_clk_gate u_row_clk_gate (
          .clk_i    (clk_i),
          .en_i     (row_rec_pos_we[j][s] && !mem_start_i),
          .test_en_i(1'b0),
          .clk_o    (row_clk)
      );

      cm_clk_gate u_col_clk_gate (
          .clk_i    (clk_i),
          .en_i     (col_rec_row_we[j][s] && !mem_start_i),
          .test_en_i(1'b0),
          .clk_o    (col_clk)
      );

      always_ff @(posedge row_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          pos_q <= '0;
        end else begin
          pos_q <= row_rec_pos_new[j][s];
        end
      end

      always_ff @(posedge col_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else begin
          row_q <= fsum_i.prow;
        end
      end

      assign row_rec_pos_q[j][s] = pos_q;
      assign col_rec_row_q[j][s] = row_q;
    end
  end

  // ===========================================================================
  // Must-repair front end
  // ===========================================================================
  an_state_e                                       an_state_q;
  an_state_e                                       an_state_d;
  logic                                            analyze_q;
  logic                                            analyze_d;
  logic                                            settle;
  logic                                            walk_start;
  logic      [                     1:0]            good_rows;
  logic      [                     1:0]            good_cols;
  logic      [                     1:0]            row_limit;
  logic      [                     1:0]            col_limit;
  logic                                            mr_busy;
  logic                                            mr_fail;
  logic      [        FSTORE_DEPTH-1:0]            cell_valid;
  logic      [        FSTORE_DEPTH-1:0][ROW_W-1:0] cell_row;
  logic      [        FSTORE_DEPTH-1:0][ IO_W-1:0] cell_io;
  logic      [                     1:0]            mr_row_en;
  logic      [                     1:0][ROW_W-1:0] mr_row;
  logic      [                     1:0]            mr_col_en;
  logic      [                     1:0][ IO_W-1:0] mr_col;
  logic      [$clog2(FSTORE_DEPTH)-1:0]            read_index;
  logic      [               ROW_W-1:0]            read_row;
  logic      [                IO_W-1:0]            read_io;

  assign good_rows = 2'd2 - {1'b0, row_rec_ovf_q[0]} - {1'b0, row_rec_ovf_q[1]};
  assign good_cols = 2'd2 - {1'b0, col_rec_ovf_q[0]} - {1'b0, col_rec_ovf_q[1]};

  // Two of each kind during the main passes, the good ones from the rerun on
  assign row_limit = (an_state_q == AN_IDLE) ? 2'd2 : good_rows;
  assign col_limit = (an_state_q == AN_IDLE) ? 2'd2 : good_cols;

  cm_mbist_bira_mr u_mr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (mem_start_i),
      .sum_valid_i (head_valid_q),
      .sum_ready_o (head_ready),
      .sum_row_i   (head_q.row),
      .sum_count_i (head_q.count),
      .sum_io_i    (head_q.io),
      .row_limit_i (row_limit),
      .col_limit_i (col_limit),
      .settle_i    (settle),
      .busy_o      (mr_busy),
      .fail_o      (mr_fail),
      .read_index_i(read_index),
      .read_row_o  (read_row),
      .read_io_o   (read_io),
      .cell_valid_o(cell_valid),
      .cell_row_o  (cell_row),
      .cell_io_o   (cell_io),
      .mr_row_en_o (mr_row_en),
      .mr_row_o    (mr_row),
      .mr_col_en_o (mr_col_en),
      .mr_col_o    (mr_col)
  );

  // ===========================================================================
  // Allocation back end
  // ===========================================================================
  logic                                       walk_busy;
  logic                                       walk_found;
  logic [                     1:0]            walk_row_used;
  logic [                     1:0][ROW_W-1:0] walk_row;
  logic [                     1:0]            walk_io_used;
  logic [                     1:0][ IO_W-1:0] walk_io;
  logic [$clog2(FSTORE_DEPTH)-1:0]            walk_index;

  // The store read port belongs to the walk while it runs and points at
  // slot 0 otherwise, where a sweep starts
  assign read_index = walk_busy ? walk_index : '0;

  cm_mbist_bira_alloc u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (mem_start_i),
      .start_i        (walk_start),
      .cell_valid_i   (cell_valid),
      .read_index_o   (walk_index),
      .read_row_i     (read_row),
      .read_io_i      (read_io),
      .mr_row_en_i    (mr_row_en),
      .mr_row_i       (mr_row),
      .mr_col_en_i    (mr_col_en),
      .mr_col_i       (mr_col),
      .row_bad_i      (row_rec_ovf_q),
      .row_pos_valid_i(row_rec_v_q),
      .row_pos_i      (row_rec_pos_q),
      .col_bad_i      (col_rec_ovf_q),
      .col_pos_valid_i(col_rec_v_q),
      .col_pos_i      (col_rec_row_q),
      .busy_o         (walk_busy),
      .found_o        (walk_found),
      .row_used_o     (walk_row_used),
      .row_o          (walk_row),
      .io_used_o      (walk_io_used),
      .io_o           (walk_io)
  );

  // ===========================================================================
  // Analysis sequence
  // ===========================================================================
  // Drain, rerun, walk
  always_comb begin
    an_state_d = an_state_q;
    analyze_d  = analyze_q || analyze_i;
    settle     = 1'b0;
    walk_start = 1'b0;

    case (an_state_q)
      AN_IDLE: begin
        if (analyze_d && (level_q == '0) && !mr_busy) begin
          analyze_d  = 1'b0;
          settle     = 1'b1;
          an_state_d = AN_SETTLE;
        end
      end
      AN_SETTLE: begin
        if (!mr_busy) begin
          if (mr_fail) begin
            an_state_d = AN_DONE;
          end else begin
            walk_start = 1'b1;
            an_state_d = AN_WALK;
          end
        end
      end
      AN_WALK: begin
        if (!walk_busy) begin
          an_state_d = AN_DONE;
        end
      end
      AN_DONE: begin
      end
      default: begin
        an_state_d = AN_IDLE;
      end
    endcase

    if (mem_start_i) begin
      an_state_d = AN_IDLE;
      analyze_d  = 1'b0;
      settle     = 1'b0;
      walk_start = 1'b0;
    end
  end

  logic needs_repair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      an_state_q     <= AN_IDLE;
      analyze_q      <= 1'b0;
      needs_repair_q <= 1'b0;
    end else begin
      an_state_q     <= an_state_d;
      analyze_q      <= analyze_d;
      needs_repair_q <= !mem_start_i && (needs_repair_q || push);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic repairable;

  assign repairable = !mr_fail && walk_found;
  assign done_o     = (an_state_q == AN_DONE);
  assign busy_o     = (level_q != '0) || mr_busy;

  // Zero outside done, so the repair unit can tell a result from none
  always_comb begin
    result_o = '0;
    if (done_o) begin
      result_o.repairable   = repairable;
      result_o.needs_repair = needs_repair_q;
      result_o.bad_spares   = {col_rec_ovf_q, row_rec_ovf_q};
      if (repairable) begin
        result_o.row_used = walk_row_used;
        result_o.row      = walk_row;
        result_o.io_used  = walk_io_used;
        result_o.io       = walk_io;
      end
    end
  end

  // Unused configuration fields
  (* unused *)
  logic unused_cfg;
  assign unused_cfg = ^{mem_cfg_i.present, mem_cfg_i.addr_bits, mem_cfg_i.col_bits,
                        mem_cfg_i.latency, mem_cfg_i.stages, mem_cfg_i.row_swap,
                        mem_cfg_i.row_xor, mem_cfg_i.col_xor};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Analysis requested since the memory started
  logic analyze_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      analyze_seen_q <= 1'b0;
    end else begin
      analyze_seen_q <= !mem_start_i && (analyze_seen_q || analyze_i);
    end
  end

  // A claimed repair, checked line by line against store, lines and records
  logic repair_holds;

  always_comb begin
    logic hit;
    repair_holds = 1'b1;
    for (int unsigned i = 0; i < FSTORE_DEPTH; i++) begin
      hit = 1'b0;
      for (int unsigned k = 0; k < 2; k++) begin
        hit = hit || (result_o.row_used[k] && (result_o.row[k] == cell_row[i])) ||
                     (result_o.io_used[k] && (result_o.io[k] == cell_io[i]));
      end
      if (cell_valid[i] && !hit) begin
        repair_holds = 1'b0;
      end
    end
    for (int unsigned m = 0; m < 2; m++) begin
      if (mr_row_en[m] && !((result_o.row_used[0] && (result_o.row[0] == mr_row[m])) ||
                            (result_o.row_used[1] && (result_o.row[1] == mr_row[m])))) begin
        repair_holds = 1'b0;
      end
      if (mr_col_en[m] && !((result_o.io_used[0] && (result_o.io[0] == mr_col[m])) ||
                            (result_o.io_used[1] && (result_o.io[1] == mr_col[m])))) begin
        repair_holds = 1'b0;
      end
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if ((result_o.row_used[j] && row_rec_ovf_q[j]) ||
          (result_o.io_used[j] && col_rec_ovf_q[j])) begin
        repair_holds = 1'b0;
      end
      for (int unsigned m = 0; m < 2; m++) begin
        if (result_o.row_used[j] && row_rec_v_q[j][m]) begin
          if (!row_rec_pos_q[j][m][IO_W]) begin
            if (!((result_o.io_used[0] && (PCOL_W'(result_o.io[0]) == row_rec_pos_q[j][m])) ||
                  (result_o.io_used[1] && (PCOL_W'(result_o.io[1]) == row_rec_pos_q[j][m]))))
            begin
              repair_holds = 1'b0;
            end
          end else if (result_o.io_used[row_rec_pos_q[j][m][0]]) begin
            repair_holds = 1'b0;
          end
        end
        if (result_o.io_used[j] && col_rec_v_q[j][m] &&
            !((result_o.row_used[0] && (result_o.row[0] == col_rec_row_q[j][m])) ||
              (result_o.row_used[1] && (result_o.row[1] == col_rec_row_q[j][m])))) begin
          repair_holds = 1'b0;
        end
      end
    end
  end

  // Summary and result ranges
  logic column_only;
  logic positions_in_range;
  logic ios_in_range;
  logic result_in_width;
  logic records_in_order;

  assign column_only = (fsum_i.count != 2'd3) && (!pos_valid[0] || pos_on_col[0]) &&
      (!pos_valid[1] || pos_on_col[1]);
  assign positions_in_range = (!pos_valid[0] || (spare_pos[0] <= mem_cfg_i.width + 1'b1)) &&
      (!pos_valid[1] || (spare_pos[1] <= mem_cfg_i.width + 1'b1));
  assign ios_in_range = ((fsum_i.count == 2'd0) || (fsum_i.pos0 < mem_cfg_i.width)) &&
      ((fsum_i.count < 2'd2) || (fsum_i.pos1 < mem_cfg_i.width));
  assign result_in_width = (!result_o.io_used[0] || (PCOL_W'(result_o.io[0]) < mem_cfg_i.width)) &&
      (!result_o.io_used[1] || (PCOL_W'(result_o.io[1]) < mem_cfg_i.width));
  assign records_in_order = (row_rec_v_q[0] != 2'b10) && (row_rec_v_q[1] != 2'b10) &&
      (col_rec_v_q[0] != 2'b10) && (col_rec_v_q[1] != 2'b10);

  `CM_ASSERT(a_queue_no_overflow, push |-> (level_q < LEVEL_W'(DEPTH)), clk_i, rst_ni)
  `CM_ASSERT(a_credit_holds, (SUM_W'(level_q) + SUM_W'(inflight_i)) <= SUM_W'(DEPTH), clk_i, rst_ni)
  `CM_ASSERT(a_file_no_overflow, push |-> (filed < LEVEL_W'(FILE_DEPTH)), clk_i, rst_ni)
  `CM_ASSERT(a_head_filled, !head_valid_q |-> (filed <= LEVEL_W'(1'b1)), clk_i, rst_ni)
  `CM_ASSERT(a_head_held, (head_valid_q && !pop && !mem_start_i) |=> head_valid_q && $stable(head_q
                                                                                                ),
             clk_i, rst_ni)
  `CM_ASSERT(a_fail_in_flight, push |-> (inflight_i != '0), clk_i, rst_ni)
  `CM_ASSERT(a_done_after_analyze, done_o |-> analyze_seen_q, clk_i, rst_ni)
  `CM_ASSERT(a_repair_holds, (done_o && result_o.repairable) |-> repair_holds, clk_i, rst_ni)
  `CM_ASSERT(a_no_summary_in_analysis,
             (fsum_i.valid && !mem_start_i) |-> (an_state_q == AN_IDLE) && !analyze_q, clk_i,
             rst_ni)
  `CM_ASSERT(a_no_verify_summary, fsum_i.valid |-> (fsum_i.run != RUN_VERIFY), clk_i, rst_ni)
  `CM_ASSERT(a_spare_column_positions, (spare_sum && !fsum_i.spare_row) |-> column_only, clk_i,
             rst_ni)
  `CM_ASSERT(a_spare_positions_in_range, spare_sum |-> positions_in_range, clk_i, rst_ni)
  `CM_ASSERT(a_main_io_in_range, push |-> ios_in_range, clk_i, rst_ni)
  `CM_ASSERT(a_result_in_width, (done_o && !mem_start_i) |-> result_in_width, clk_i, rst_ni)
  `CM_ASSERT(a_records_in_order, records_in_order, clk_i, rst_ni)
  `CM_ASSERT(a_analyze_once, analyze_i |-> (an_state_q == AN_IDLE) && !analyze_q, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_credit_known, credit_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `CM_ASSERT(a_result_known, done_o |-> !$isunknown(result_o), clk_i, rst_ni)
  `CM_COVER(c_queue_full, level_q == LEVEL_W'(DEPTH), clk_i, rst_ni)
  `CM_COVER(c_unrepairable, done_o && !result_o.repairable, clk_i, rst_ni)
  `CM_COVER(c_crossing, spare_sum && fsum_i.spare_row && pos_valid[0] && pos_on_col[0], clk_i,
            rst_ni)
`endif

endmodule
