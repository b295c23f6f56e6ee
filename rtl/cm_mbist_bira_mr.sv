// =============================================================================
// cm_mbist_bira_mr.sv : fault store and must-repair cascade
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_bira_mr
  import cm_mbist_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, the flops use it asynchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // Main-pass summary at the queue head, registered
    input  logic                       sum_valid_i,
    output logic                       sum_ready_o,
    input  logic [ROW_W-1:0]           sum_row_i,
    input  logic [      1:0]           sum_count_i,
    input  logic [      1:0][IO_W-1:0] sum_io_i,

    // Spares taken as good, rerun at analysis
    input  logic [1:0] row_limit_i,
    input  logic [1:0] col_limit_i,
    input  logic       settle_i,
    output logic       busy_o,
    output logic       fail_o,

    // Store read port, used while idle
    input  logic [$clog2(FSTORE_DEPTH)-1:0] read_index_i,
    output logic [               ROW_W-1:0] read_row_o,
    output logic [                IO_W-1:0] read_io_o,

    // Store and must-repair lines
    output logic [FSTORE_DEPTH-1:0]            cell_valid_o,
    output logic [FSTORE_DEPTH-1:0][ROW_W-1:0] cell_row_o,
    output logic [FSTORE_DEPTH-1:0][ IO_W-1:0] cell_io_o,
    output logic [             1:0]            mr_row_en_o,
    output logic [             1:0][ROW_W-1:0] mr_row_o,
    output logic [             1:0]            mr_col_en_o,
    output logic [             1:0][ IO_W-1:0] mr_col_o
);

  // Sweep slots are the store entries, then the two held cells
  localparam int unsigned CELLS = FSTORE_DEPTH;
  localparam int unsigned SLOTS = FSTORE_DEPTH + 2;
  localparam int unsigned CELL_IDX_W = $clog2(CELLS);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_SWEEP = 2'd1,
    ST_PLACE = 2'd2
  } state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Line counts as at-least flags {>= 3, >= 2, >= 1}, reduced as a tree
  function automatic logic [2:0] merge(logic [2:0] a, logic [2:0] b);
    logic [2:0] sum;
    sum[0] = a[0] || b[0];
    sum[1] = a[1] || b[1] || (a[0] && b[0]);
    sum[2] = a[2] || b[2] || (a[1] && b[0]) || (a[0] && b[1]);
    return sum;
  endfunction

  function automatic logic [2:0] at_least(logic [CELLS-1:0] bits);
    logic [CELLS-1:0][2:0] group;
    for (int unsigned k = 0; k < CELLS; k++) begin
      group[k] = {2'b00, bits[k]};
    end
    for (int unsigned step = 1; step < CELLS; step = step * 2) begin
      for (int unsigned k = 0; k + step < CELLS; k = k + 2 * step) begin
        group[k] = merge(group[k], group[k+step]);
      end
    end
    return group[0];
  endfunction

  // Stored cells plus new cells on a line above the spares of the other kind
  // still unassigned. The new cells join the count last, because they wait
  // for the store lookup.
  function automatic logic exceeds(logic [1:0] spares_left, logic [2:0] stored_count,
                                   logic [1:0] new_cells);
    logic [2:0] count;
    count = merge(stored_count, {1'b0, &new_cells, |new_cells});
    case (spares_left)
      2'd0:    return count[0];
      2'd1:    return count[1];
      2'd2:    return count[2];
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [CELL_IDX_W-1:0] first_cell(logic [CELLS-1:0] bits);
    logic [CELL_IDX_W-1:0] index;
    logic                  found;
    index = '0;
    found = 1'b0;
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (bits[k] && !found) begin
        index = CELL_IDX_W'(k);
        found = 1'b1;
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  state_e                             state_q;
  state_e                             state_d;
  logic                               fail_q;
  logic                               fail_d;
  logic   [SLOT_IDX_W-1:0]            sweep_q;
  logic   [SLOT_IDX_W-1:0]            sweep_d;
  logic                               changed_q;
  logic                               changed_d;
  logic   [     CELLS-1:0]            cell_v_q;
  logic   [     CELLS-1:0]            cell_v_d;
  logic   [     CELLS-1:0][ROW_W-1:0] cell_row_q;
  logic   [     CELLS-1:0][ IO_W-1:0] cell_io_q;
  logic   [           1:0]            mr_row_en_q;
  logic   [           1:0]            mr_row_en_d;
  logic   [           1:0][ROW_W-1:0] mr_row_q;
  logic   [           1:0]            mr_col_en_q;
  logic   [           1:0]            mr_col_en_d;
  logic   [           1:0][ IO_W-1:0] mr_col_q;
  logic   [     ROW_W-1:0]            held_row_q;
  logic   [           1:0][ IO_W-1:0] held_io_q;
  logic   [           1:0]            held_v_q;
  logic   [           1:0]            held_v_d;
  logic   [     ROW_W-1:0]            slot_row_q;
  logic   [      IO_W-1:0]            slot_io_q;

  // ===========================================================================
  // Slot fetch
  // ===========================================================================
  // A sweep reads the slot it checks one cycle ahead into a register, so the
  // store comparators start from flops. Slot data cannot change under the
  // sweep, since nothing is stored during one, and validity is read live.
  // Outside a sweep the read index must be zero unless the allocation walk
  // reads, so that slot 0 is ready when a sweep starts.
  logic                               take;
  logic                               sweep;
  logic                               place;
  logic                               last_slot;
  logic   [SLOT_IDX_W-1:0]            next_slot;
  logic   [SLOT_IDX_W-1:0]            fetch;
  logic   [     ROW_W-1:0]            fetch_row;
  logic   [      IO_W-1:0]            fetch_io;
  logic                               slot_v;

  assign take      = (state_q == ST_IDLE) && sum_valid_i && !fail_q;
  assign sweep     = (state_q == ST_SWEEP);
  assign place     = (state_q == ST_PLACE);
  assign last_slot = (sweep_q == SLOT_IDX_W'(SLOTS - 1));
  assign next_slot = (sweep && !last_slot) ? sweep_q + 1'b1 : '0;
  assign fetch     = sweep ? next_slot : SLOT_IDX_W'(read_index_i);

  always_comb begin
    fetch_row = held_row_q;
    fetch_io  = held_io_q[fetch[0]];
    if (fetch < SLOT_IDX_W'(CELLS)) begin
      fetch_row = cell_row_q[fetch[CELL_IDX_W-1:0]];
      fetch_io  = cell_io_q[fetch[CELL_IDX_W-1:0]];
    end
  end

  always_comb begin
    slot_v = held_v_q[sweep_q[0]];
    if (sweep_q < SLOT_IDX_W'(CELLS)) begin
      slot_v = cell_v_q[sweep_q[CELL_IDX_W-1:0]];
    end
  end

  // ===========================================================================
  // Probe
  // ===========================================================================
  // The probe is the summary at the head in idle and the fetched slot in a
  // sweep. Both use the same comparators against the store.
  logic [ROW_W-1:0]            probe_row;
  logic [      1:0][ IO_W-1:0] probe_io;
  logic [CELLS-1:0]            row_match;
  logic [      1:0][CELLS-1:0] io_match;

  assign probe_row   = sweep ? slot_row_q : sum_row_i;
  assign probe_io[0] = sweep ? slot_io_q : sum_io_i[0];
  assign probe_io[1] = sum_io_i[1];

  always_comb begin
    for (int unsigned i = 0; i < CELLS; i++) begin
      row_match[i]   = cell_row_q[i] == probe_row;
      io_match[0][i] = cell_io_q[i] == probe_io[0];
      io_match[1][i] = cell_io_q[i] == probe_io[1];
    end
  end

  // ===========================================================================
  // New cells of a summary
  // ===========================================================================
  logic       row_on_mr;
  logic [1:0] io_on_mr;
  logic [1:0] stored;
  logic [1:0] fresh;
  logic       force_row;

  assign row_on_mr = (mr_row_en_q[0] && (mr_row_q[0] == sum_row_i)) ||
                     (mr_row_en_q[1] && (mr_row_q[1] == sum_row_i));

  // The summary names every failing IO, so cells on must-repair columns are
  // dropped here, before they reach the line counts
  always_comb begin
    for (int unsigned m = 0; m < 2; m++) begin
      io_on_mr[m] = (mr_col_en_q[0] && (mr_col_q[0] == sum_io_i[m])) ||
                    (mr_col_en_q[1] && (mr_col_q[1] == sum_io_i[m]));
      stored[m] = |(cell_v_q & row_match & io_match[m]);
      fresh[m]    = (sum_count_i > 2'(m)) && (sum_count_i != 2'd3) && !row_on_mr &&
                    !io_on_mr[m] && !stored[m];
    end
  end

  assign force_row = take && (sum_count_i == 2'd3) && !row_on_mr;

  // ===========================================================================
  // Lines through the probe
  // ===========================================================================
  logic [      1:0]           new_v;
  logic [ROW_W-1:0]           new_row;
  logic [      1:0][IO_W-1:0] new_io;
  logic [      1:0]           held_on_row;
  logic [      1:0]           held_on_col;
  logic [CELLS-1:0]           row_cells;
  logic [CELLS-1:0]           col_cells;
  logic [CELLS-1:0]           col1_cells;
  logic [      1:0]           row_new;
  logic [      1:0]           col_new;
  logic [      1:0]           col1_new;
  logic [SLOTS-1:0]           row_line;
  logic [SLOTS-1:0]           col_line;
  logic [SLOTS-1:0]           col1_line;
  logic [      1:0]           mr_rows;
  logic [      1:0]           mr_cols;
  logic [      1:0]           rows_left;
  logic [      1:0]           cols_left;
  logic                       over_limit;
  logic                       viol_row;
  logic                       viol_col;
  logic                       viol_col1;

  assign new_v   = (sweep || place) ? held_v_q : (take ? fresh : 2'b00);
  assign new_row = (sweep || place) ? held_row_q : sum_row_i;
  assign new_io  = (sweep || place) ? held_io_q : sum_io_i;

  // The held cells share one row and never share an IO
  assign held_on_row = sweep ? {2{held_row_q == probe_row}} : 2'b11;
  assign held_on_col = sweep ? {held_io_q[1] == probe_io[0], held_io_q[0] == probe_io[0]} :
                               2'b01;

  assign row_cells  = cell_v_q & row_match;
  assign col_cells  = cell_v_q & io_match[0];
  assign col1_cells = cell_v_q & io_match[1];
  assign row_new    = new_v & held_on_row;
  assign col_new    = new_v & held_on_col;
  assign col1_new   = {new_v[1], 1'b0};
  assign row_line   = {row_new, row_cells};
  assign col_line   = {col_new, col_cells};
  assign col1_line  = {col1_new, col1_cells};

  assign mr_rows    = {1'b0, mr_row_en_q[0]} + {1'b0, mr_row_en_q[1]};
  assign mr_cols    = {1'b0, mr_col_en_q[0]} + {1'b0, mr_col_en_q[1]};
  assign rows_left  = row_limit_i - mr_rows;
  assign cols_left  = col_limit_i - mr_cols;
  assign over_limit = (mr_rows > row_limit_i) || (mr_cols > col_limit_i);

  // A summary can only break the lines through its own cells; a sweep
  // checks the row and the column of one slot.
  assign viol_row  = (sweep ? slot_v : (|new_v)) &&
                     exceeds(cols_left, at_least(row_cells), row_new);
  assign viol_col  = (sweep ? slot_v : new_v[0]) &&
                     exceeds(rows_left, at_least(col_cells), col_new);
  assign viol_col1 = !sweep && new_v[1] && exceeds(rows_left, at_least(col1_cells), col1_new);

  // ===========================================================================
  // Store placement
  // ===========================================================================
  // One store write per cycle: a second new cell waits one cycle in place
  logic [     CELLS-1:0] free;
  logic [CELL_IDX_W-1:0] entry;
  logic                  room;

  assign free  = ~cell_v_q;
  assign entry = first_cell(free);
  assign room  = (new_v == 2'b00) || ((new_v != 2'b11) && (|free)) || (|(free & (free - 1'b1)));

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic             mark_row;
  logic             mark_col;
  logic [ IO_W-1:0] mark_io;
  logic [SLOTS-1:0] kill;
  logic [CELLS-1:0] insert;
  logic             settled;
  logic             evaluate;

  assign evaluate = take || sweep || place;

  always_comb begin
    state_d     = state_q;
    fail_d      = fail_q;
    sweep_d     = sweep_q;
    changed_d   = changed_q;
    mr_row_en_d = mr_row_en_q;
    mr_col_en_d = mr_col_en_q;
    held_v_d    = held_v_q;
    mark_row    = 1'b0;
    mark_col    = 1'b0;
    mark_io     = probe_io[0];
    kill        = '0;
    insert      = '0;
    settled     = 1'b0;

    // Rerun over the store with the spares that passed their test
    if (!evaluate && settle_i && !fail_q) begin
      state_d   = ST_SWEEP;
      sweep_d   = '0;
      changed_d = 1'b0;
      held_v_d  = 2'b00;
    end

    if (evaluate) begin
      if (place) begin
        settled = 1'b1;
      end else if (over_limit) begin
        fail_d = 1'b1;
      end else if (force_row || viol_row) begin
        mark_row = 1'b1;
        kill     = force_row ? {2'b11, row_match} : row_line;
      end else if (viol_col) begin
        mark_col = 1'b1;
        kill     = col_line;
      end else if (viol_col1) begin
        mark_col = 1'b1;
        mark_io  = probe_io[1];
        kill     = col1_line;
      end else begin
        settled = !sweep || (last_slot && !changed_q);
      end

      // Lines are only ever added, so the cascade settles where it would in
      // any marking order; a full sweep without a change ends it.
      if (mark_row) begin
        if (mr_rows < row_limit_i) begin
          mr_row_en_d[mr_row_en_q[0]] = 1'b1;
        end else begin
          fail_d = 1'b1;
        end
      end
      if (mark_col) begin
        if (mr_cols < col_limit_i) begin
          mr_col_en_d[mr_col_en_q[0]] = 1'b1;
        end else begin
          fail_d = 1'b1;
        end
      end
      held_v_d = new_v & ~kill[SLOTS-1:CELLS];

      if (mark_row || mark_col) begin
        state_d   = ST_SWEEP;
        changed_d = sweep && !last_slot;
        sweep_d   = next_slot;
      end else if (sweep && !settled) begin
        changed_d = changed_q && !last_slot;
        sweep_d   = next_slot;
      end

      // Remaining new cells to the store
      if (settled) begin
        state_d  = ST_IDLE;
        held_v_d = 2'b00;
        if (!room) begin
          fail_d = 1'b1;
        end else begin
          if (new_v != 2'b00) begin
            insert[entry] = 1'b1;
          end
          if (new_v == 2'b11) begin
            held_v_d = 2'b10;
            state_d  = ST_PLACE;
          end
        end
      end

      // A failing step changes nothing but the flag
      if (fail_d) begin
        state_d     = ST_IDLE;
        mr_row_en_d = mr_row_en_q;
        mr_col_en_d = mr_col_en_q;
        kill        = '0;
        insert      = '0;
      end
    end

    cell_v_d = (cell_v_q & ~kill[CELLS-1:0]) | insert;

    if (clear_i) begin
      state_d     = ST_IDLE;
      fail_d      = 1'b0;
      cell_v_d    = '0;
      mr_row_en_d = '0;
      mr_col_en_d = '0;
      held_v_d    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      fail_q      <= 1'b0;
      sweep_q     <= '0;
      changed_q   <= 1'b0;
      cell_v_q    <= '0;
      mr_row_en_q <= '0;
      mr_col_en_q <= '0;
      held_v_q    <= '0;
      slot_row_q  <= '0;
      slot_io_q   <= '0;
    end else begin
      state_q     <= state_d;
      fail_q      <= fail_d;
      sweep_q     <= sweep_d;
      changed_q   <= changed_d;
      cell_v_q    <= cell_v_d;
      mr_row_en_q <= mr_row_en_d;
      mr_col_en_q <= mr_col_en_d;
      held_v_q    <= held_v_d;
      slot_row_q  <= fetch_row;
      slot_io_q   <= fetch_io;
    end
  end

  // ===========================================================================
  // Payload registers
  // ===========================================================================
  // Store entries, must-repair lines and held cells load rarely, so each
  // group sits behind a clock gate instead of a hold multiplexer per bit.
  logic            line_write;
  logic [     1:0] row_write;
  logic [     1:0] col_write;
  logic [IO_W-1:0] insert_io;

  assign line_write = evaluate && !fail_d && !clear_i;
  assign insert_io  = new_io[!new_v[0]];

  for (genvar i = 0; i < CELLS; i++) begin : g_cell
    cm_gated_reg #(
        .WIDTH(ROW_W + IO_W)
    ) u_cell (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (insert[i]),
        .d_i   ({new_row, insert_io}),
        .q_o   ({cell_row_q[i], cell_io_q[i]})
    );
  end

  for (genvar k = 0; k < 2; k++) begin : g_line
    assign row_write[k] = line_write && mark_row && (mr_row_en_q[0] == 1'(unsigned'(k)));
    assign col_write[k] = line_write && mark_col && (mr_col_en_q[0] == 1'(unsigned'(k)));

    cm_gated_reg #(
        .WIDTH(ROW_W)
    ) u_row (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (row_write[k]),
        .d_i   (probe_row),
        .q_o   (mr_row_q[k])
    );

    cm_gated_reg #(
        .WIDTH(IO_W)
    ) u_col (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (col_write[k]),
        .d_i   (mark_io),
        .q_o   (mr_col_q[k])
    );
  end

  cm_gated_reg #(
      .WIDTH(ROW_W + 2 * IO_W)
  ) u_held (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   ({sum_row_i, sum_io_i}),
      .q_o   ({held_row_q, held_io_q})
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign sum_ready_o  = (state_q == ST_IDLE);
  assign busy_o       = sweep || place;
  assign fail_o       = fail_q;
  assign read_row_o   = fetch_row;
  assign read_io_o    = fetch_io;
  assign cell_valid_o = cell_v_q;
  assign cell_row_o   = cell_row_q;
  assign cell_io_o    = cell_io_q;
  assign mr_row_en_o  = mr_row_en_q;
  assign mr_row_o     = mr_row_q;
  assign mr_col_en_o  = mr_col_en_q;
  assign mr_col_o     = mr_col_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A sweep ends after at most one pass per must-repair line it can add,
  // one pass that finds nothing, and the pass it started in
  localparam int unsigned SWEEP_BOUND = 6 * SLOTS;

  logic        store_on_mr;
  logic        store_twice;
  logic        line_over;
  logic [31:0] sweep_cycles_q;

  // Every stored line within the spares left, the cell waiting in place
  // counted with the store
  always_comb begin
    logic        [CELLS:0]            valid;
    logic        [CELLS:0][ROW_W-1:0] row;
    logic        [CELLS:0][ IO_W-1:0] io;
    int unsigned                      on_row;
    int unsigned                      on_col;

    valid      = {place && held_v_q[1], cell_v_q};
    row[CELLS] = held_row_q;
    io[CELLS]  = held_io_q[1];
    for (int unsigned a = 0; a < CELLS; a++) begin
      row[a] = cell_row_q[a];
      io[a]  = cell_io_q[a];
    end
    store_on_mr = 1'b0;
    store_twice = 1'b0;
    line_over   = 1'b0;
    for (int unsigned a = 0; a <= CELLS; a++) begin
      on_row = 0;
      on_col = 0;
      for (int unsigned b = 0; b <= CELLS; b++) begin
        on_row += 32'(valid[b] && (row[b] == row[a]));
        on_col += 32'(valid[b] && (io[b] == io[a]));
      end
      if (valid[a] && ((on_row > 32'(cols_left)) || (on_col > 32'(rows_left)))) begin
        line_over = 1'b1;
      end
      for (int unsigned m = 0; m < 2; m++) begin
        if (valid[a] && ((mr_row_en_q[m] && (row[a] == mr_row_q[m])) ||
                         (mr_col_en_q[m] && (io[a] == mr_col_q[m])))) begin
          store_on_mr = 1'b1;
        end
      end
      for (int unsigned b = a + 1; b <= CELLS; b++) begin
        if (valid[a] && valid[b] && (row[a] == row[b]) && (io[a] == io[b])) begin
          store_twice = 1'b1;
        end
      end
    end
  end

  // Data of the slot under the sweep, read directly
  logic [ROW_W-1:0] fetch_check_row;
  logic [ IO_W-1:0] fetch_check_io;

  always_comb begin
    fetch_check_row = held_row_q;
    fetch_check_io  = held_io_q[sweep_q[0]];
    if (sweep_q < SLOT_IDX_W'(CELLS)) begin
      fetch_check_row = cell_row_q[sweep_q[CELL_IDX_W-1:0]];
      fetch_check_io  = cell_io_q[sweep_q[CELL_IDX_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cycles_q <= '0;
    end else begin
      sweep_cycles_q <= sweep ? sweep_cycles_q + 1 : '0;
    end
  end

  `CM_ASSERT(a_store_off_mr_lines, !store_on_mr, clk_i, rst_ni)
  `CM_ASSERT(a_store_no_duplicate, !store_twice, clk_i, rst_ni)
  `CM_ASSERT(a_store_within_limits,
             ((state_q != ST_SWEEP) && !fail_q && !over_limit) |-> !line_over, clk_i, rst_ni)
  `CM_ASSERT(a_sweep_settles, sweep_cycles_q < SWEEP_BOUND, clk_i, rst_ni)
  `CM_ASSERT(a_slot_fetched,
             sweep |-> (slot_row_q == fetch_check_row) && (slot_io_q == fetch_check_io), clk_i,
             rst_ni)
  `CM_ASSERT(a_read_index_idle, (take || settle_i) |-> (read_index_i == '0), clk_i, rst_ni)
  `CM_ASSERT(a_mr_rows_in_order, mr_row_en_q != 2'b10, clk_i, rst_ni)
  `CM_ASSERT(a_mr_cols_in_order, mr_col_en_q != 2'b10, clk_i, rst_ni)
  `CM_ASSERT(a_held_distinct, (held_v_q == 2'b11) |-> (held_io_q[0] != held_io_q[1]), clk_i, rst_ni)
  `CM_ASSERT(a_summary_distinct,
             (sum_valid_i && (sum_count_i == 2'd2)) |-> (sum_io_i[0] != sum_io_i[1]), clk_i, rst_ni)
  `CM_ASSERT(a_settle_alone, !(settle_i && sum_valid_i), clk_i, rst_ni)
  `CM_ASSERT(a_limits, (row_limit_i <= 2'd2) && (col_limit_i <= 2'd2), clk_i, rst_ni)
  `CM_ASSERT(a_sweep_in_range, sweep |-> (sweep_q < SLOT_IDX_W'(SLOTS)), clk_i, rst_ni)
  `CM_ASSERT(a_place_one, place |-> (held_v_q == 2'b10) && (|free), clk_i, rst_ni)
  `CM_ASSERT(a_state_legal, (state_q == ST_IDLE) || (state_q == ST_SWEEP) || (state_q == ST_PLACE),
             clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `CM_COVER(c_cascade_in_sweep, sweep && (viol_row || viol_col), clk_i, rst_ni)
  `CM_COVER(c_store_full, settled && !room, clk_i, rst_ni)
  `CM_COVER(c_second_io_line, take && !force_row && !viol_row && !viol_col && viol_col1, clk_i,
            rst_ni)
`endif

endmodule
