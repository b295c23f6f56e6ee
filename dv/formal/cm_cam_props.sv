// =============================================================================
// cm_cam_props.sv : syndrome CAM checker for proofs and simulation
// =============================================================================

// Every property is one expression over registered state, so that Yosys takes
// it. The assumptions describe the sequencer side of the credit rule; in
// simulation they are checked like assertions. The properties fall in three
// groups, proved one after the other: queue structure, allocation order, and
// the records that leave.
module cm_cam_props
  import cm_mbist_pkg::*;
#(
    localparam int unsigned PTR_W   = CAM_AW + 1,
    localparam int unsigned KEY_W   = ROW_W + COL_W,
    localparam int unsigned TAG_W   = BKG_W + ELEM_W + RPOS_W,
    localparam int unsigned STAMP_W = CAM_AW + 2,
    localparam int unsigned SUM_W   = PTR_W + 1,
    // Round trip D = latency + 2 + stages, reads in flight F = D + 3
    localparam int unsigned D_FIXED = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    // Unit ports
    input logic                         abort_i,
    // verilator lint_off UNUSEDSIGNAL
    // Latency and stages set the full limit; the syndrome is not checked here
    input cm_mem_cfg_t                  mem_cfg_i,
    input cm_cmp_out_t                  cmp_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [INFLIGHT_W-1:0] inflight_i,
    input logic                         credit_i,
    input logic                         rec_valid_i,
    input logic                         rec_ready_i,
    input cm_cam_rec_t                  rec_i,
    input logic                         busy_i,
    // Unit state
    input logic        [ CAM_DEPTH-1:0] used_i,
    input logic        [ CAM_DEPTH-1:0] open_i,
    input logic        [     PTR_W-1:0] head_i,
    input logic        [     PTR_W-1:0] bound_i,
    input logic        [     PTR_W-1:0] tail_i,
    input logic        [    CAM_AW-1:0] order_i     [CAM_DEPTH],
    input logic        [     KEY_W-1:0] key_i       [CAM_DEPTH],
    input logic        [   MAX_OPS-1:0] mask_i      [CAM_DEPTH],
    input logic        [     TAG_W-1:0] tag_i       [CAM_DEPTH],
    input logic                         enter_i,
    input logic                         alloc_i,
    input logic                         mark_i,
    input logic        [    CAM_AW-1:0] free_index_i
);

  // ===========================================================================
  // Derived values
  // ===========================================================================
  logic [  PTR_W-1:0] used_count;
  logic [  PTR_W-1:0] open_count;
  logic [  PTR_W-1:0] closed_count;
  logic [  PTR_W-1:0] open_limit;
  logic [  PTR_W-1:0] used_ones;
  logic [  PTR_W-1:0] open_ones;
  logic [  KEY_W-1:0] key_in;
  logic [  TAG_W-1:0] tag_in;
  logic [MAX_OPS-1:0] rpos_bit;
  logic               retire;
  logic               pop_record;
  logic [  KEY_W-1:0] rec_key;
  logic [  TAG_W-1:0] rec_tag;

  assign used_count = tail_i - head_i;
  assign open_count = tail_i - bound_i;
  assign closed_count = bound_i - head_i;
  assign open_limit   = PTR_W'(CAM_DEPTH - D_FIXED - PIPE_EXTRA) - PTR_W'(mem_cfg_i.latency)
                      - PTR_W'(mem_cfg_i.stages);
  assign used_ones = PTR_W'(unsigned'($countones(used_i)));
  assign open_ones = PTR_W'(unsigned'($countones(open_i)));
  assign key_in = {cmp_i.prow, cmp_i.pcol};
  assign tag_in = {cmp_i.pass, cmp_i.elem, cmp_i.rlast};
  assign rpos_bit = MAX_OPS'(1'b1) << cmp_i.rpos;
  assign retire = cmp_i.valid && cmp_i.read;
  assign pop_record = rec_valid_i && rec_ready_i && !rec_i.group_end && !abort_i;
  assign rec_key = {rec_i.prow, rec_i.pcol};
  assign rec_tag = {rec_i.pass, rec_i.elem, rec_i.rlast};

  // ===========================================================================
  // History
  // ===========================================================================
  logic        [INFLIGHT_W-1:0] inflight_prev_q;
  logic                         retire_prev_q;
  logic                         credit_prev_q;
  logic                         busy_prev_q;
  logic        [           1:0] latency_prev_q;
  logic        [           1:0] stages_prev_q;
  logic        [   STAMP_W-1:0] alloc_count_q;
  logic        [   STAMP_W-1:0] pop_count_q;
  logic                         mark_q;
  logic                         merge_q;
  logic        [ CAM_DEPTH-1:0] open_prev_q;
  logic                         hold_q;
  cm_cam_rec_t                  held_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_prev_q <= '0;
      retire_prev_q   <= 1'b0;
      credit_prev_q   <= 1'b0;
      busy_prev_q     <= 1'b0;
      latency_prev_q  <= '0;
      stages_prev_q   <= '0;
      alloc_count_q   <= '0;
      pop_count_q     <= '0;
      mark_q          <= 1'b0;
      merge_q         <= 1'b0;
      open_prev_q     <= '0;
      hold_q          <= 1'b0;
      held_rec_q      <= '0;
    end else begin
      inflight_prev_q <= inflight_i;
      retire_prev_q   <= retire;
      credit_prev_q   <= credit_i;
      busy_prev_q     <= busy_i;
      latency_prev_q  <= mem_cfg_i.latency;
      stages_prev_q   <= mem_cfg_i.stages;
      held_rec_q      <= rec_i;
      open_prev_q     <= open_i;
      if (abort_i) begin
        alloc_count_q <= '0;
        pop_count_q   <= '0;
        mark_q        <= 1'b0;
        merge_q       <= 1'b0;
        hold_q        <= 1'b0;
      end else begin
        alloc_count_q <= alloc_count_q + STAMP_W'(alloc_i);
        pop_count_q   <= pop_count_q + STAMP_W'(pop_record);
        mark_q        <= mark_i;
        merge_q       <= enter_i && !alloc_i && !mark_i;
        hold_q        <= rec_valid_i && !rec_ready_i;
      end
    end
  end

  // ===========================================================================
  // Shadow entries
  // ===========================================================================
  // Written from the unit inputs alone: key, read positions and tag of every
  // allocation, and merges found by the shadow keys
  logic [    KEY_W-1:0] shadow_key_q [CAM_DEPTH];
  logic [  MAX_OPS-1:0] shadow_mask_q[CAM_DEPTH];
  logic [    TAG_W-1:0] shadow_tag_q [CAM_DEPTH];
  logic [CAM_DEPTH-1:0] shadow_hit;
  logic                 miss;

  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_shadow
    assign shadow_hit[i] = open_i[i] && (shadow_key_q[i] == key_in);

    always_ff @(posedge clk_i) begin
      if (alloc_i && (free_index_i == CAM_AW'(unsigned'(i)))) begin
        shadow_key_q[i]  <= key_in;
        shadow_mask_q[i] <= rpos_bit;
        shadow_tag_q[i]  <= tag_in;
      end else if (enter_i && shadow_hit[i]) begin
        shadow_mask_q[i] <= shadow_mask_q[i] | rpos_bit;
      end
    end
  end

  assign miss = enter_i && (shadow_hit == '0);

  // ===========================================================================
  // Queue slots
  // ===========================================================================
  // A slot is live between head and tail, and open between bound and tail
  logic [   CAM_AW-1:0] slot_offset[CAM_DEPTH];
  logic [CAM_DEPTH-1:0] slot_live;
  logic [CAM_DEPTH-1:0] slot_open;

  for (genvar s = 0; s < CAM_DEPTH; s++) begin : g_slot
    logic [CAM_AW-1:0] from_bound;

    assign slot_offset[s] = CAM_AW'(unsigned'(s)) - head_i[CAM_AW-1:0];
    assign from_bound     = CAM_AW'(unsigned'(s)) - bound_i[CAM_AW-1:0];
    assign slot_live[s]   = PTR_W'(slot_offset[s]) < used_count;
    assign slot_open[s]   = PTR_W'(from_bound) < open_count;
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  // A read is issued only while the credit is high, and the count of reads in
  // flight moves by the issue of the previous cycle minus its retirement.
  m_issue_on_credit :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    (SUM_W'(inflight_i) + SUM_W'(retire_prev_q) == SUM_W'(inflight_prev_q))
    || (credit_prev_q
        && (SUM_W'(inflight_i) + SUM_W'(retire_prev_q) == SUM_W'(inflight_prev_q) + SUM_W'(1'b1))));

  m_retire_in_flight :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !retire || (inflight_i != '0));

  // The memory, and with it the full limit, changes only after a quiet cycle
  m_limit_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_prev_q
    || ((mem_cfg_i.latency == latency_prev_q) && (mem_cfg_i.stages == stages_prev_q)));

  // ===========================================================================
  // Queue structure
  // ===========================================================================
  // Entries in use never above 16, open entries never above 16 - F
  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_count <= PTR_W'(CAM_DEPTH));

  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count <= used_count);

  a_open_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count <= open_limit);

  a_used_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_ones == used_count);

  a_open_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_ones == open_count);

  a_open_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_i & ~used_i) == '0);

  // Only failing reads of the main passes enter, and a read that merges
  // closes no entry
  a_enter_main_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enter_i || (cmp_i.valid && cmp_i.read && cmp_i.fail && (cmp_i.run == RUN_MAIN)));

  a_merge_keeps_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_q || (open_i == open_prev_q));

  // A quiet cycle leaves the CAM empty
  a_quiet_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_prev_q || (used_count == '0));

  // Under the credit rule a failing read that misses always finds a free entry
  a_credit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    SUM_W'(used_count) + SUM_W'(inflight_i) <= SUM_W'(CAM_DEPTH));

  a_credit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_i == (SUM_W'(used_count) + SUM_W'(inflight_i) < SUM_W'(CAM_DEPTH)));

  a_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || !used_i[free_index_i]);

  // An element end closes every open entry
  a_closed_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_q || (open_i == '0));

  // Live slots hold distinct entries in use, open exactly in the open slots.
  // Written pairwise with constant indices, which keeps the induction step
  // free of nested lookups.
  for (genvar s = 0; s < CAM_DEPTH; s++) begin : g_slot_check
    for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_entry
      a_slot_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(slot_live[s] && (order_i[s] == CAM_AW'(unsigned'(i))))
        || (used_i[i] && (open_i[i] == slot_open[s])));
    end

    for (genvar t = s + 1; t < CAM_DEPTH; t++) begin : g_other
      a_slot_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(slot_live[s] && slot_live[t] && (order_i[s] == order_i[t])));
    end
  end

  // Every entry in use sits in a live slot
  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_entry_queued
    logic [CAM_DEPTH-1:0] in_slot;
    for (genvar s = 0; s < CAM_DEPTH; s++) begin : g_in_slot
      assign in_slot[s] = slot_live[s] && (order_i[s] == CAM_AW'(unsigned'(i)));
    end

    a_entry_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !used_i[i] || (in_slot != '0));
  end

  // ===========================================================================
  // Allocation order
  // ===========================================================================
  // Every allocation not yet exported is in use
  a_count_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_count_q - pop_count_q == STAMP_W'(used_count));

  // One allocation, chosen freely by the solver, is followed to its export.
  // Its place is the count of records to leave before it. It stays in use,
  // is closed exactly when its place is among the closed ones, and leaves as
  // the record of its own number: nothing lost or duplicated, and records
  // close and leave in allocation order.
  logic [STAMP_W-1:0] track_index_q;
  logic               tracked_q;
  logic [ CAM_AW-1:0] track_entry_q;
  logic [  PTR_W-1:0] track_place_q;
  logic               track_start;
  logic               track_pop;

  assign track_start = alloc_i && (alloc_count_q == track_index_q);
  assign track_pop   = tracked_q && pop_record && (rec_i.entry == track_entry_q);

  // Held without reset: a free constant in the proofs, a random one in
  // simulation
  always_ff @(posedge clk_i) begin
    track_index_q <= track_index_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q     <= 1'b0;
      track_entry_q <= '0;
      track_place_q <= '0;
    end else if (abort_i) begin
      tracked_q <= 1'b0;
    end else if (track_start) begin
      tracked_q     <= 1'b1;
      track_entry_q <= free_index_i;
      track_place_q <= used_count - PTR_W'(pop_record);
    end else begin
      if (track_pop) begin
        tracked_q <= 1'b0;
      end
      track_place_q <= track_place_q - PTR_W'(pop_record);
    end
  end

  a_track_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracked_q || (STAMP_W'(track_place_q) == track_index_q - pop_count_q));

  a_track_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracked_q
    || (used_i[track_entry_q] && (track_place_q < used_count)
        && (open_i[track_entry_q] == (track_place_q >= closed_count))));

  for (genvar s = 0; s < CAM_DEPTH; s++) begin : g_track_slot
    a_track_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked_q && (CAM_AW'(unsigned'(s)) == head_i[CAM_AW-1:0] + track_place_q[CAM_AW-1:0]))
      || (order_i[s] == track_entry_q));
  end

  // Its record leaves exactly when its place reaches the head
  a_track_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tracked_q && pop_record) || ((track_place_q == '0) == (rec_i.entry == track_entry_q)));

  // ===========================================================================
  // Records
  // ===========================================================================
  // A closed entry is offered
  a_closed_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((used_i & ~open_i) == '0) || rec_valid_i);

  // A failing read allocates exactly when it misses every open entry
  a_alloc_on_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i == miss);

  // A record leaves with the key, read positions and tag of its allocation
  a_pop_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pop_record
    || ((rec_key == shadow_key_q[rec_i.entry]) && (rec_i.mask == shadow_mask_q[rec_i.entry])
        && (rec_tag == shadow_tag_q[rec_i.entry])));

  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_entry_check
    a_entry_payload :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !used_i[i]
      || ((key_i[i] == shadow_key_q[i]) && (mask_i[i] == shadow_mask_q[i])
          && (tag_i[i] == shadow_tag_q[i])));

    // No two open entries with the same key
    for (genvar j = i + 1; j < CAM_DEPTH; j++) begin : g_pair
      a_open_key_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(open_i[i] && open_i[j] && (key_i[i] == key_i[j])));
    end
  end

  // The offer holds until it is taken or aborted
  a_rec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q || (rec_valid_i && (rec_i == held_rec_q)));

`ifndef FORMAL
  // ===========================================================================
  // Simulation twins in sequence form
  // ===========================================================================
  a_rec_hold_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_i && !rec_ready_i && !abort_i |=> rec_valid_i && $stable(
      rec_i
  ));

  a_closed_after_mark_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_i |=> open_i == '0);
`endif

endmodule
