// =============================================================================
// cm_mbist_cam.sv : syndrome accumulation CAM and export queue
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_cam
  import cm_mbist_pkg::*;
(
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         active_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency and stages of the entry set the full limit, and element
    // ends alone close entries, so the pass-end marker is not needed
    input  cm_mem_cfg_t                  mem_cfg_i,
    input  cm_cmp_out_t                  cmp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [INFLIGHT_W-1:0] inflight_i,
    output logic                         credit_o,
    input  logic                         abort_i,
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output cm_cam_rec_t                  rec_o,
    input  logic        [    CAM_AW-1:0] syn_index_i,
    output logic        [    DATA_W-1:0] syn_o,
    output logic                         busy_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PTR_W = CAM_AW + 1;
  localparam int unsigned KEY_W = ROW_W + COL_W;
  localparam int unsigned TAG_W = BKG_W + ELEM_W + RPOS_W;
  localparam int unsigned SUM_W = PTR_W + 1;

  // Forward and return registers of the test bus, outside the memory's own
  // latency and stages
  localparam int unsigned BUS_FIXED = 2;

  // ===========================================================================
  // State
  // ===========================================================================
  // Entry flags
  logic [CAM_DEPTH-1:0] used_q, used_d;
  logic [CAM_DEPTH-1:0] open_q, open_d;
  logic [CAM_DEPTH-1:0] partial_q, partial_d;
  logic [CAM_DEPTH-1:0] group_last_q, group_last_d;

  // Entry payload
  logic [KEY_W-1:0] entry_key[CAM_DEPTH];
  logic [MAX_OPS-1:0] entry_mask[CAM_DEPTH];

  // Queue in allocation order, closed entries from head to bound and open
  // ones from bound to tail
  logic [CAM_AW-1:0] order_q[CAM_DEPTH];
  logic [PTR_W-1:0] head_q, head_d;
  logic [PTR_W-1:0] bound_q, bound_d;
  logic [PTR_W-1:0] tail_q, tail_d;

  // Group end token ahead of the queue head
  logic token_q, token_d;
  logic [TAG_W-1:0] token_tag_q, token_tag_d;

  // Input tracking
  logic [CAM_AW-1:0] youngest_q;
  logic [CAM_AW-1:0] held_entry_q;
  logic drop_q, drop_d;

  // ===========================================================================
  // Input qualification
  // ===========================================================================
  logic               accept;
  logic               enter;
  logic               mark;
  logic [  KEY_W-1:0] key_in;
  logic [  TAG_W-1:0] tag_in;
  logic [MAX_OPS-1:0] rpos_bit;

  // Reads in flight at an abort belong to the aborted run. They are dropped
  // until the sequencer's count of reads in flight reaches zero.
  assign accept   = active_i && !abort_i && !drop_q && cmp_i.valid && (cmp_i.run == RUN_MAIN);
  assign enter    = accept && cmp_i.read && cmp_i.fail;
  assign mark     = accept && cmp_i.elem_end;
  assign key_in   = {cmp_i.prow, cmp_i.pcol};
  assign tag_in   = {cmp_i.pass, cmp_i.elem, cmp_i.rlast};
  assign rpos_bit = MAX_OPS'(1'b1) << cmp_i.rpos;

  assign drop_d   = abort_i || (drop_q && (inflight_i != '0));

  // ===========================================================================
  // Match
  // ===========================================================================
  logic [CAM_DEPTH-1:0] hits;
  logic                 hit_any;
  logic                 hit_held;
  logic [   CAM_AW-1:0] hit_index;

  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_match
    assign hits[i] = open_q[i] && (entry_key[i] == key_in);
  end

  assign hit_any  = |hits;
  assign hit_held = hits[held_entry_q];

  always_comb begin
    hit_index = '0;
    for (int unsigned i = 0; i < CAM_DEPTH; i++) begin
      if (hits[i]) begin
        hit_index = hit_index | CAM_AW'(i);
      end
    end
  end

  // ===========================================================================
  // Allocation and partial close
  // ===========================================================================
  logic [PTR_W-1:0] used_count;
  logic [PTR_W-1:0] open_count;
  logic [PTR_W-1:0] full_limit;
  logic [CAM_AW-1:0] free_index;
  logic [CAM_AW-1:0] oldest_entry;
  logic [CAM_AW-1:0] target;
  logic alloc;
  logic close_partial;

  assign used_count = tail_q - head_q;
  assign open_count = tail_q - bound_q;

  // Full at 16 - F open entries, with F = latency + stages + 2 + 3
  assign full_limit = PTR_W'(CAM_DEPTH - BUS_FIXED - PIPE_EXTRA)
                    - PTR_W'(mem_cfg_i.latency) - PTR_W'(mem_cfg_i.stages);

  always_comb begin
    free_index = '0;
    for (int unsigned i = CAM_DEPTH; i > 0; i--) begin
      if (!used_q[i-1]) begin
        free_index = CAM_AW'(i - 1);
      end
    end
  end

  assign oldest_entry  = order_q[bound_q[CAM_AW-1:0]];
  assign alloc         = enter && !hit_any;
  assign close_partial = alloc && (open_count >= full_limit);
  assign target        = hit_any ? hit_index : free_index;

  // ===========================================================================
  // Export side
  // ===========================================================================
  logic [CAM_AW-1:0] head_entry;
  logic [ TAG_W-1:0] head_tag;
  logic              offer_record;
  logic              pop;
  logic              pop_record;
  logic              pop_token;

  assign head_entry   = order_q[head_q[CAM_AW-1:0]];
  assign offer_record = !token_q && (head_q != bound_q);
  assign rec_valid_o  = token_q || (head_q != bound_q);
  assign pop          = rec_valid_o && rec_ready_i;
  assign pop_record   = pop && !token_q;
  assign pop_token    = pop && token_q;

  always_comb begin
    rec_o = '0;
    if (token_q) begin
      rec_o.group_end                       = 1'b1;
      {rec_o.pass, rec_o.elem, rec_o.rlast} = token_tag_q;
    end else begin
      rec_o.partial                         = partial_q[head_entry];
      {rec_o.pass, rec_o.elem, rec_o.rlast} = head_tag;
      {rec_o.prow, rec_o.pcol}              = entry_key[head_entry];
      rec_o.mask                            = entry_mask[head_entry];
      rec_o.entry                           = head_entry;
    end
  end

  // ===========================================================================
  // Element end and group tokens
  // ===========================================================================
  // The youngest entry of an element is still open at its end, because a
  // partial close always takes an older one. The group end token therefore
  // rides as a flag on that entry and is offered once the entry is popped.
  logic              mark_last;
  logic              token_from_pop;
  logic [CAM_AW-1:0] last_entry;

  assign mark_last      = mark && (enter || (open_count != '0));
  assign last_entry     = alloc ? free_index : youngest_q;
  assign token_from_pop = pop_record && group_last_q[head_entry];

  assign token_d        = token_from_pop || (token_q && !pop_token);
  assign token_tag_d    = token_from_pop ? head_tag : token_tag_q;

  // ===========================================================================
  // Queue pointers and entry flags
  // ===========================================================================
  assign tail_d         = tail_q + PTR_W'(alloc);
  assign head_d         = head_q + PTR_W'(pop_record);
  assign bound_d        = mark ? tail_d : bound_q + PTR_W'(close_partial);

  always_comb begin
    used_d       = used_q;
    open_d       = open_q;
    partial_d    = partial_q;
    group_last_d = group_last_q;

    if (pop_record) begin
      used_d[head_entry] = 1'b0;
    end

    if (close_partial) begin
      open_d[oldest_entry]    = 1'b0;
      partial_d[oldest_entry] = 1'b1;
    end

    if (alloc) begin
      used_d[free_index]       = 1'b1;
      open_d[free_index]       = 1'b1;
      partial_d[free_index]    = 1'b0;
      group_last_d[free_index] = 1'b0;
    end

    if (mark) begin
      open_d = '0;
    end

    if (mark_last) begin
      group_last_d[last_entry] = 1'b1;
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      open_q       <= '0;
      partial_q    <= '0;
      group_last_q <= '0;
      head_q       <= '0;
      bound_q      <= '0;
      tail_q       <= '0;
      token_q      <= 1'b0;
      token_tag_q  <= '0;
      youngest_q   <= '0;
      held_entry_q <= '0;
      drop_q       <= 1'b0;
    end else if (abort_i) begin
      used_q       <= '0;
      open_q       <= '0;
      partial_q    <= '0;
      group_last_q <= '0;
      head_q       <= '0;
      bound_q      <= '0;
      tail_q       <= '0;
      token_q      <= 1'b0;
      drop_q       <= 1'b1;
    end else begin
      used_q       <= used_d;
      open_q       <= open_d;
      partial_q    <= partial_d;
      group_last_q <= group_last_d;
      head_q       <= head_d;
      bound_q      <= bound_d;
      tail_q       <= tail_d;
      token_q      <= token_d;
      token_tag_q  <= token_tag_d;
      drop_q       <= drop_d;
      if (alloc) begin
        youngest_q <= free_index;
      end
      if (enter) begin
        held_entry_q <= target;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < CAM_DEPTH; s++) begin
        order_q[s] <= '0;
      end
    end else if (alloc) begin
      order_q[tail_q[CAM_AW-1:0]] <= free_index;
    end
  end

  // ===========================================================================
  // Keys and read-position masks
  // ===========================================================================
  // A merge writes the key again with the value it matched, so one clock
  // gate serves key and mask.
  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_entry
    logic entry_alloc;
    logic entry_write;
    logic entry_clk;

    assign entry_alloc = alloc && (free_index == CAM_AW'(unsigned'(i)));
    assign entry_write = entry_alloc || (enter && hits[i]);

    cm_clk_gate u_clk_gate (
        .clk_i    (clk_i),
        .en_i     (entry_write),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    logic [  KEY_W-1:0] key_q;
    logic [MAX_OPS-1:0] mask_q;

    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        key_q  <= '0;
        mask_q <= '0;
      end else begin
        key_q  <= key_in;
        mask_q <= (entry_alloc ? '0 : mask_q) | rpos_bit;
      end
    end

    assign entry_key[i]  = key_q;
    assign entry_mask[i] = mask_q;
  end

  // ===========================================================================
  // Element tags
  // ===========================================================================
  // Only closed entries at the queue head are read, and those are never
  // written
  cm_rf_1r1w #(
      .DEPTH(CAM_DEPTH),
      .WIDTH(TAG_W)
  ) u_tag_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .we_i     (alloc),
      .waddr_i  (free_index),
      .wdata_i  (tag_in),
      .re_i     (offer_record),
      .raddr_i  (head_entry),
      .rdata_o  (head_tag),
      .wdata_q_o()
  );

  // ===========================================================================
  // Syndromes
  // ===========================================================================
  // The payload store has a single read port, which belongs to the exporter.
  // A merge therefore ORs into the store's write data register, the last
  // written syndrome, instead of reading the store. The sequencer visits each
  // address once per element, so every merge lands on that entry. The
  // exporter reads only the record offered at the queue head.
  logic [DATA_W-1:0] syn_wdata;
  logic [DATA_W-1:0] held_syndrome;

  assign syn_wdata = cmp_i.syndrome | (hit_held ? held_syndrome : '0);

  cm_rf_1r1w #(
      .DEPTH(CAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_syndrome_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .we_i     (enter),
      .waddr_i  (target),
      .wdata_i  (syn_wdata),
      .re_i     (offer_record),
      .raddr_i  (syn_index_i),
      .rdata_o  (syn_o),
      .wdata_q_o(held_syndrome)
  );

  // ===========================================================================
  // Credit and busy
  // ===========================================================================
  assign credit_o = (SUM_W'(used_count) + SUM_W'(inflight_i)) < SUM_W'(CAM_DEPTH);
  assign busy_o   = (used_count != '0) || token_q || enter;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Allocation stamps, for the order checks only
  logic [PTR_W:0] stamp_next_q;
  logic [PTR_W:0] stamp_q[CAM_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_next_q <= '0;
      for (int unsigned i = 0; i < CAM_DEPTH; i++) begin
        stamp_q[i] <= '0;
      end
    end else if (alloc && !abort_i) begin
      stamp_next_q        <= stamp_next_q + 1'b1;
      stamp_q[free_index] <= stamp_next_q;
    end
  end

  // Queue membership of each entry
  logic [CAM_DEPTH-1:0] slot_live;
  logic [CAM_DEPTH-1:0] slot_open;
  logic [CAM_DEPTH-1:0] entry_queued;
  logic [CAM_DEPTH-1:0] entry_in_open_range;

  always_comb begin
    logic [CAM_AW-1:0] from_head;
    logic [CAM_AW-1:0] from_bound;
    entry_queued        = '0;
    entry_in_open_range = '0;
    for (int unsigned s = 0; s < CAM_DEPTH; s++) begin
      from_head    = CAM_AW'(s) - head_q[CAM_AW-1:0];
      from_bound   = CAM_AW'(s) - bound_q[CAM_AW-1:0];
      slot_live[s] = PTR_W'(from_head) < used_count;
      slot_open[s] = PTR_W'(from_bound) < open_count;
      if (slot_live[s]) begin
        entry_queued[order_q[s]] = 1'b1;
      end
      if (slot_open[s]) begin
        entry_in_open_range[order_q[s]] = 1'b1;
      end
    end
  end

  // Offer of the previous cycle, for the handshake check
  logic        hold_q;
  cm_cam_rec_t held_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      held_rec_q <= '0;
    end else begin
      hold_q     <= rec_valid_o && !rec_ready_i && !abort_i;
      held_rec_q <= rec_o;
    end
  end

  // Each property is one expression over registered state and the inputs,
  // so that the same text serves the formal proofs.

  // Counts
  `CM_ASSERT(a_used_bound, used_count <= PTR_W'(CAM_DEPTH), clk_i, rst_ni)
  `CM_ASSERT(a_open_bound, open_count <= used_count, clk_i, rst_ni)
  `CM_ASSERT(a_used_flags, $countones(used_q) == int'(used_count), clk_i, rst_ni)
  `CM_ASSERT(a_open_flags, $countones(open_q) == int'(open_count), clk_i, rst_ni)
  `CM_ASSERT(a_open_is_used, (open_q & ~used_q) == '0, clk_i, rst_ni)

  // No entry lost: every entry in use sits in the queue exactly once, and the
  // open ones in its open part
  `CM_ASSERT(a_entry_queued, entry_queued == used_q, clk_i, rst_ni)
  `CM_ASSERT(a_entry_open_range, entry_in_open_range == open_q, clk_i, rst_ni)

  // Queue order is allocation order
  for (genvar s = 0; s < CAM_DEPTH; s++) begin : g_order_check
    localparam int unsigned NEXT = (unsigned'(s) + 1) % CAM_DEPTH;
    `CM_ASSERT(a_queue_order,
               !(slot_live[s] && slot_live[NEXT] && (CAM_AW'(NEXT) != head_q[CAM_AW-1:0]))
               || (stamp_q[order_q[NEXT]] == stamp_q[order_q[s]] + 1'b1),
               clk_i, rst_ni)
  end

  // Open keys unique
  for (genvar i = 0; i < CAM_DEPTH; i++) begin : g_key_check
    for (genvar j = i + 1; j < CAM_DEPTH; j++) begin : g_pair
      `CM_ASSERT(a_open_key_unique, !(open_q[i] && open_q[j] && (entry_key[i] == entry_key[j])),
                 clk_i, rst_ni)
    end
  end

  // Input rules
  `CM_ASSERT(a_no_drop, !alloc || !(&used_q), clk_i, rst_ni)
  `CM_ASSERT(a_hit_onehot, $onehot0(hits), clk_i, rst_ni)
  `CM_ASSERT(a_merge_on_held, !(enter && hit_any) || hit_held, clk_i, rst_ni)

  // Token placement
  `CM_ASSERT(a_group_end_on_open, !mark_last || alloc || open_q[youngest_q], clk_i, rst_ni)
  `CM_ASSERT(a_group_end_once, !mark_last || alloc || !group_last_q[youngest_q], clk_i, rst_ni)
  `CM_ASSERT(a_head_closed, !rec_valid_o || token_q || !open_q[head_entry], clk_i, rst_ni)

  // Record handshake, withdrawn only by an abort
  `CM_ASSERT(a_rec_hold, !hold_q || (rec_valid_o && (rec_o == held_rec_q)), clk_i, rst_ni)

  `CM_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_credit_known, credit_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  // Coverage
  `CM_COVER(c_merge_back_to_back, enter && hit_any && $past(enter), clk_i, rst_ni)
  `CM_COVER(c_partial_close, close_partial, clk_i, rst_ni)
  `CM_COVER(c_partial_in_flight, close_partial && (inflight_i != '0), clk_i, rst_ni)
  `CM_COVER(c_mark_many_open, mark && (open_count >= PTR_W'(3'd4)), clk_i, rst_ni)
  `CM_COVER(c_token_from_pop, token_from_pop, clk_i, rst_ni)
  `CM_COVER(c_export_stall, rec_valid_o && !rec_ready_i, clk_i, rst_ni)
  `CM_COVER(c_credit_low, !credit_o, clk_i, rst_ni)
`endif

endmodule
