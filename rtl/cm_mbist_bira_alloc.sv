// =============================================================================
// cm_mbist_bira_alloc.sv : spare allocation over every spare order
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_bira_alloc
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, the flops use it asynchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic start_i,

    // Store and must-repair lines after the rerun
    input  logic [        FSTORE_DEPTH-1:0]            cell_valid_i,
    output logic [$clog2(FSTORE_DEPTH)-1:0]            read_index_o,
    input  logic [               ROW_W-1:0]            read_row_i,
    input  logic [                IO_W-1:0]            read_io_i,
    input  logic [                     1:0]            mr_row_en_i,
    input  logic [                     1:0][ROW_W-1:0] mr_row_i,
    input  logic [                     1:0]            mr_col_en_i,
    input  logic [                     1:0][ IO_W-1:0] mr_col_i,

    // Spare records: physical columns of each spare row, with bit 8 set and
    // bit 0 the index for a spare column; rows of each spare column
    input logic [1:0]                  row_bad_i,
    input logic [1:0][1:0]             row_pos_valid_i,
    input logic [1:0][1:0][PCOL_W-1:0] row_pos_i,
    input logic [1:0]                  col_bad_i,
    input logic [1:0][1:0]             col_pos_valid_i,
    input logic [1:0][1:0][ ROW_W-1:0] col_pos_i,

    // Allocation, indexed by spare
    output logic                  busy_o,
    output logic                  found_o,
    output logic [1:0]            row_used_o,
    output logic [1:0][ROW_W-1:0] row_o,
    output logic [1:0]            io_used_o,
    output logic [1:0][ IO_W-1:0] io_o
);

  // Work list of store cells, spare row positions and spare column positions
  localparam int unsigned CELLS = FSTORE_DEPTH;
  localparam int unsigned CELL_IDX_W = $clog2(FSTORE_DEPTH);
  localparam int unsigned ITEMS = FSTORE_DEPTH + 8;
  localparam int unsigned ITEM_IDX_W = $clog2(ITEMS);
  localparam int unsigned ROW_ITEM = FSTORE_DEPTH;
  localparam int unsigned COL_ITEM = FSTORE_DEPTH + 4;

  typedef enum logic [1:0] {
    AL_IDLE = 2'd0,
    AL_SEEK = 2'd1,
    AL_LOAD = 2'd2,
    AL_WALK = 2'd3
  } state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Kind sequence, one bit per spare step, first step in bit 3, 1 a column.
  // Ascending values give the orders with a row spare first at the first
  // difference.
  function automatic logic kinds_ok(logic [3:0] kinds, logic [2:0] length, logic [1:0] cols);
    logic [2:0] ones;
    ones = 3'(kinds[0]) + 3'(kinds[1]) + 3'(kinds[2]) + 3'(kinds[3]);
    return (ones == 3'(cols)) && ((kinds & (4'hF >> length)) == 4'h0);
  endfunction

  function automatic logic [ITEM_IDX_W-1:0] first_item(logic [ITEMS-1:0] bits);
    logic [ITEM_IDX_W-1:0] index;
    logic                  found;
    index = '0;
    found = 1'b0;
    for (int unsigned k = 0; k < ITEMS; k++) begin
      if (bits[k] && !found) begin
        index = ITEM_IDX_W'(k);
        found = 1'b1;
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Spares left after must-repair
  // ===========================================================================
  logic [1:0] good_rows;
  logic [1:0] good_cols;
  logic [1:0] mr_rows;
  logic [1:0] mr_cols;
  logic [1:0] free_rows;
  logic [1:0] free_cols;
  logic [2:0] steps;
  logic       crossing_seen;
  logic       row_swap_ok;
  logic       col_swap_ok;
  logic       mr_row_low;
  logic       mr_col_low;

  assign good_rows = {1'b0, !row_bad_i[0]} + {1'b0, !row_bad_i[1]};
  assign good_cols = {1'b0, !col_bad_i[0]} + {1'b0, !col_bad_i[1]};
  assign mr_rows   = {1'b0, mr_row_en_i[0]} + {1'b0, mr_row_en_i[1]};
  assign mr_cols   = {1'b0, mr_col_en_i[0]} + {1'b0, mr_col_en_i[1]};
  assign free_rows = good_rows - mr_rows;
  assign free_cols = good_cols - mr_cols;
  assign steps     = {1'b0, free_rows} + {1'b0, free_cols};

  always_comb begin
    crossing_seen = 1'b0;
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        crossing_seen = crossing_seen || (row_pos_valid_i[j][m] && row_pos_i[j][m][IO_W]);
      end
    end
  end

  // Swapping the two spares of a kind can change the outcome only when one
  // of them is left to choose and something tells them apart: positions on a
  // spare of that kind, or for the columns a spare row failing at a crossing.
  // A skipped order mirrors one tried before it and ends the same way.
  assign row_swap_ok = (good_rows == 2'd2) && (mr_rows != 2'd2) && (|row_pos_valid_i);
  assign col_swap_ok = (good_cols == 2'd2) && (mr_cols != 2'd2) &&
      ((|col_pos_valid_i) || crossing_seen);

  // Index of the lower of two must-repair lines
  assign mr_row_low = mr_row_i[1] < mr_row_i[0];
  assign mr_col_low = mr_col_i[1] < mr_col_i[0];

  // ===========================================================================
  // Orders
  // ===========================================================================
  state_e                             state_q;
  state_e                             state_d;
  logic                               found_q;
  logic                               found_d;
  logic   [           3:0]            kinds_q;
  logic   [           3:0]            kinds_d;
  logic                               row_swap_q;
  logic                               row_swap_d;
  logic                               col_swap_q;
  logic                               col_swap_d;
  logic   [           2:0]            step_q;
  logic   [           2:0]            step_d;
  logic   [     ITEMS-1:0]            done_q;
  logic   [     ITEMS-1:0]            done_d;
  logic   [           1:0]            row_used_q;
  logic   [           1:0]            row_used_d;
  logic   [           1:0][ROW_W-1:0] row_line_q;
  logic   [           1:0][ROW_W-1:0] row_line_d;
  logic   [           1:0]            col_used_q;
  logic   [           1:0]            col_used_d;
  logic   [           1:0][ IO_W-1:0] col_line_q;
  logic   [           1:0][ IO_W-1:0] col_line_d;
  logic   [           1:0]            row_line_we;
  logic   [           1:0]            col_line_we;

  // ===========================================================================
  // Walk step
  // ===========================================================================
  logic   [     ITEMS-1:0]            pending;
  logic   [ITEM_IDX_W-1:0]            item;
  logic                               item_cell;
  logic                               item_row_pos;
  logic                               item_col_pos;
  logic   [     ROW_W-1:0]            item_row;
  logic   [      IO_W-1:0]            item_io;
  logic                               item_crossing;
  logic                               row_hit;
  logic                               io_hit;
  logic                               covered;
  logic                               take_col;
  logic                               row_first;
  logic                               col_first;
  logic                               row_next;
  logic                               col_next;
  logic                               row_good;
  logic                               col_good;
  logic                               crossing_clash;

  always_comb begin
    pending = '0;
    pending[CELLS-1:0] = cell_valid_i & ~done_q[CELLS-1:0];
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        pending[ROW_ITEM+2*j+m] = row_used_q[j] && row_pos_valid_i[j][m] && !done_q[ROW_ITEM+2*j+m];
        pending[COL_ITEM+2*j+m] = col_used_q[j] && col_pos_valid_i[j][m] && !done_q[COL_ITEM+2*j+m];
      end
    end
  end

  assign item         = first_item(pending);
  assign item_cell    = item < ITEM_IDX_W'(ROW_ITEM);
  assign item_row_pos = !item_cell && (item < ITEM_IDX_W'(COL_ITEM));
  assign item_col_pos = item >= ITEM_IDX_W'(COL_ITEM);

  assign read_index_o = item[CELL_IDX_W-1:0];

  always_comb begin
    item_row      = read_row_i;
    item_io       = read_io_i;
    item_crossing = 1'b0;
    if (item_row_pos) begin
      item_io       = row_pos_i[item[1]][item[0]][IO_W-1:0];
      item_crossing = row_pos_i[item[1]][item[0]][IO_W];
    end else if (item_col_pos) begin
      item_row = col_pos_i[item[1]][item[0]];
    end
  end

  assign row_hit = (row_used_q[0] && (row_line_q[0] == item_row)) ||
                   (row_used_q[1] && (row_line_q[1] == item_row));
  assign io_hit  = (col_used_q[0] && (col_line_q[0] == item_io)) ||
                   (col_used_q[1] && (col_line_q[1] == item_io));

  // A spare row position is a physical column and needs that IO on a spare
  // column; a spare column position is a row and needs that row on a spare
  // row. A position on a spare column is checked once the walk ends.
  assign covered = (item_cell && (row_hit || io_hit)) ||
                   (item_row_pos && (item_crossing || io_hit)) || (item_col_pos && row_hit);

  assign take_col = kinds_q[2'd3-step_q[1:0]];

  // Next spare of a kind in this order
  assign row_first = row_swap_q;
  assign col_first = col_swap_q;
  assign row_next = (!row_bad_i[row_first] && !row_used_q[row_first]) ? row_first : !row_first;
  assign col_next = (!col_bad_i[col_first] && !col_used_q[col_first]) ? col_first : !col_first;

  // First good spare of a kind, for must-repair lines
  assign row_good = !row_bad_i[row_first] ? row_first : !row_first;
  assign col_good = !col_bad_i[col_first] ? col_first : !col_first;

  // A used spare row that fails where a used spare column crosses it
  always_comb begin
    crossing_clash = 1'b0;
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (row_used_q[j] && row_pos_valid_i[j][m] && row_pos_i[j][m][IO_W] &&
            col_used_q[row_pos_i[j][m][0]]) begin
          crossing_clash = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic walk_fail;

  always_comb begin
    state_d     = state_q;
    found_d     = found_q;
    kinds_d     = kinds_q;
    row_swap_d  = row_swap_q;
    col_swap_d  = col_swap_q;
    step_d      = step_q;
    done_d      = done_q;
    row_used_d  = row_used_q;
    row_line_d  = row_line_q;
    col_used_d  = col_used_q;
    col_line_d  = col_line_q;
    row_line_we = '0;
    col_line_we = '0;
    walk_fail   = 1'b0;

    case (state_q)
      AL_IDLE: begin
        if (start_i) begin
          found_d    = 1'b0;
          kinds_d    = '0;
          row_swap_d = 1'b0;
          col_swap_d = 1'b0;
          state_d    = AL_SEEK;
        end
      end

      // Count up to the next kind sequence with the right number of each kind
      AL_SEEK: begin
        if (kinds_ok(kinds_q, steps, free_cols)) begin
          state_d = AL_LOAD;
        end else if (kinds_q == 4'hF) begin
          state_d = AL_IDLE;
        end else begin
          kinds_d = kinds_q + 4'd1;
        end
      end

      // Must-repair lines take the first good spares of the order; two lines
      // of a kind take spares 0 and 1, lower line first
      AL_LOAD: begin
        row_used_d  = '0;
        row_line_d  = '0;
        col_used_d  = '0;
        col_line_d  = '0;
        row_line_we = 2'b11;
        col_line_we = 2'b11;
        if (mr_row_en_i[1]) begin
          row_used_d    = 2'b11;
          row_line_d[0] = mr_row_i[mr_row_low];
          row_line_d[1] = mr_row_i[!mr_row_low];
        end else if (mr_row_en_i[0]) begin
          row_used_d[row_good] = 1'b1;
          row_line_d[row_good] = mr_row_i[0];
        end
        if (mr_col_en_i[1]) begin
          col_used_d    = 2'b11;
          col_line_d[0] = mr_col_i[mr_col_low];
          col_line_d[1] = mr_col_i[!mr_col_low];
        end else if (mr_col_en_i[0]) begin
          col_used_d[col_good] = 1'b1;
          col_line_d[col_good] = mr_col_i[0];
        end
        done_d  = '0;
        step_d  = '0;
        state_d = AL_WALK;
      end

      AL_WALK: begin
        if (!(|pending)) begin
          if (crossing_clash) begin
            walk_fail = 1'b1;
          end else begin
            found_d = 1'b1;
            state_d = AL_IDLE;
          end
        end else if (covered) begin
          done_d[item] = 1'b1;
        end else if (step_q == steps) begin
          walk_fail = 1'b1;
        end else if (take_col) begin
          if (item_col_pos) begin
            walk_fail = 1'b1;
          end else begin
            col_used_d[col_next]  = 1'b1;
            col_line_d[col_next]  = item_io;
            col_line_we[col_next] = 1'b1;
            done_d[item]          = 1'b1;
            step_d                = step_q + 3'd1;
          end
        end else begin
          if (item_row_pos) begin
            walk_fail = 1'b1;
          end else begin
            row_used_d[row_next]  = 1'b1;
            row_line_d[row_next]  = item_row;
            row_line_we[row_next] = 1'b1;
            done_d[item]          = 1'b1;
            step_d                = step_q + 3'd1;
          end
        end

        if (walk_fail) begin
          state_d = AL_LOAD;
          if (!col_swap_q && col_swap_ok) begin
            col_swap_d = 1'b1;
          end else if (!row_swap_q && row_swap_ok) begin
            row_swap_d = 1'b1;
            col_swap_d = 1'b0;
          end else if (kinds_q != 4'hF) begin
            kinds_d    = kinds_q + 4'd1;
            row_swap_d = 1'b0;
            col_swap_d = 1'b0;
            state_d    = AL_SEEK;
          end else begin
            state_d = AL_IDLE;
          end
        end
      end

      default: begin
        state_d = AL_IDLE;
      end
    endcase

    if (clear_i) begin
      state_d    = AL_IDLE;
      found_d    = 1'b0;
      row_used_d = '0;
      col_used_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= AL_IDLE;
      found_q    <= 1'b0;
      kinds_q    <= '0;
      row_swap_q <= 1'b0;
      col_swap_q <= 1'b0;
      step_q     <= '0;
      done_q     <= '0;
      row_used_q <= '0;
      col_used_q <= '0;
    end else begin
      state_q    <= state_d;
      found_q    <= found_d;
      kinds_q    <= kinds_d;
      row_swap_q <= row_swap_d;
      col_swap_q <= col_swap_d;
      step_q     <= step_d;
      done_q     <= done_d;
      row_used_q <= row_used_d;
      col_used_q <= col_used_d;
    end
  end

  // Lines load at the start of a candidate and when the walk takes a spare,
  // behind clock gates
  for (genvar k = 0; k < 2; k++) begin : g_line
    cm_gated_reg #(
        .WIDTH(ROW_W)
    ) u_row (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (row_line_we[k]),
        .d_i   ((state_q == AL_LOAD) ? row_line_d[k] : item_row),
        .q_o   (row_line_q[k])
    );

    cm_gated_reg #(
        .WIDTH(IO_W)
    ) u_col (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (col_line_we[k]),
        .d_i   ((state_q == AL_LOAD) ? col_line_d[k] : item_io),
        .q_o   (col_line_q[k])
    );
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign busy_o     = (state_q != AL_IDLE);
  assign found_o    = found_q;
  assign row_used_o = row_used_q;
  assign row_o      = row_line_q;
  assign io_used_o  = col_used_q;
  assign io_o       = col_line_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  `CM_STATIC_ASSERT(s_item_layout, (CELLS == 8) && (PCOL_W == IO_W + 1))

  // A walk step that takes a new spare
  logic takes_row;
  logic takes_col;

  assign takes_row = (state_q == AL_WALK) && (|pending) && !covered && (step_q != steps) &&
      !take_col && !item_row_pos;
  assign takes_col = (state_q == AL_WALK) && (|pending) && !covered && (step_q != steps) &&
      take_col && !item_col_pos;

  `CM_ASSERT(a_spares_cover_mr, !busy_o || ((mr_rows <= good_rows) && (mr_cols <= good_cols)),
             clk_i, rst_ni)
  `CM_ASSERT(a_row_spare_left, takes_row |-> !row_bad_i[row_next] && !row_used_q[row_next], clk_i,
             rst_ni)
  `CM_ASSERT(a_col_spare_left, takes_col |-> !col_bad_i[col_next] && !col_used_q[col_next], clk_i,
             rst_ni)
  `CM_ASSERT(a_no_bad_spare_used,
             ((row_used_q & row_bad_i) == 2'b00) && ((col_used_q & col_bad_i) == 2'b00), clk_i,
             rst_ni)
  `CM_ASSERT(a_start_idle, !start_i || (state_q == AL_IDLE), clk_i, rst_ni)
  `CM_ASSERT(
      a_no_swap_with_two_lines,
      (state_q == AL_LOAD) |-> !(row_swap_q && mr_row_en_i[1]) && !(col_swap_q && mr_col_en_i[1]),
      clk_i, rst_ni)
  `CM_COVER(c_row_swap, (state_q == AL_LOAD) && row_swap_q, clk_i, rst_ni)
  `CM_COVER(c_col_swap, (state_q == AL_LOAD) && col_swap_q, clk_i, rst_ni)
  `CM_COVER(c_crossing_clash, (state_q == AL_WALK) && !(|pending) && crossing_clash, clk_i, rst_ni)
  `CM_COVER(c_position_taken, (state_q == AL_WALK) && !covered && !item_cell && (step_q != steps),
            clk_i, rst_ni)
`endif

endmodule
