// =============================================================================
// cm_fuse_image.sv : repair image, capture and entry flags
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_image
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter cm_fuse_table_t FUSE_TABLE = cm_fuse_chip_pkg::CHIP_FUSE_TABLE
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic test_en_i,

    // Capture, status as on the signature input
    input  logic                          cap_valid_i,
    output logic                          cap_ready_o,
    input  logic           [MEM_ID_W-1:0] cap_mem_i,
    input  cm_sig_status_e                cap_status_i,
    input  cm_repair_t                    cap_value_i,
    output logic                          cap_busy_o,
    output logic                          ev_unrepairable_o,
    output logic                          ev_absent_o,

    // Read port of the controller's arbiter, entry valid in the grant cycle
    input  logic                          rd_req_i,
    input  logic           [MEM_ID_W-1:0] rd_mem_i,
    output logic                          rd_gnt_o,
    output cm_fuse_entry_t                rd_entry_o,

    // Records of the load's record pass
    input logic                      rec_valid_i,
    input logic       [MEM_ID_W-1:0] rec_mem_i,
    input cm_repair_t                rec_value_i,

    // Entry flags
    input  logic                clear_i,
    input  logic                pend_all_i,
    input  logic                clean_i,
    input  logic [NUM_MEMS-1:0] clean_mask_i,
    input  logic                take_i,
    input  logic [MEM_ID_W-1:0] take_mem_i,
    output logic [NUM_MEMS-1:0] valid_o,
    output logic [NUM_MEMS-1:0] dirty_o,
    output logic [NUM_MEMS-1:0] pending_o
);

  // Present memories of the table
  function automatic logic [NUM_MEMS-1:0] present_mask(cm_fuse_table_t fuse_table);
    logic [NUM_MEMS-1:0] mask;
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      mask[i] = fuse_table[i].present;
    end
    return mask;
  endfunction

  localparam logic [NUM_MEMS-1:0] MEM_PRESENT = present_mask(FUSE_TABLE);

  function automatic logic [NUM_MEMS-1:0] entry_bit(logic [MEM_ID_W-1:0] mem);
    logic [NUM_MEMS-1:0] mask;
    mask      = '0;
    mask[mem] = 1'b1;
    return mask;
  endfunction

  // ===========================================================================
  // Capture stages
  // ===========================================================================
  // A capture is taken into the compare stage, which reads the entry and
  // compares it, and a changed value is written in the cycle after. The
  // write cannot share the compare cycle, because the register file does not
  // support a read of the entry it writes in the same cycle.
  logic                          cap_take;
  logic                          compare_q;
  logic                          write_d;
  logic                          write_q;
  logic                          cap_clk;
  logic           [MEM_ID_W-1:0] cap_mem_q;
  cm_sig_status_e                cap_status_q;
  cm_repair_t                    cap_value_q;
  logic                          cap_present;
  logic                          cap_repaired;
  logic                          cap_read;
  logic                          cap_differs;
  cm_repair_t                    rf_rdata;
  logic           [NUM_MEMS-1:0] valid_q;

  assign cap_ready_o = !compare_q;
  assign cap_take    = cap_valid_i && cap_ready_o;

  // Payload, held canonical
  cm_clk_gate u_cap_clk_gate (
      .clk_i    (clk_i),
      .en_i     (cap_take),
      .test_en_i(test_en_i),
      .clk_o    (cap_clk)
  );

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_mem_q    <= '0;
      cap_status_q <= SIG_UNTESTED;
      cap_value_q  <= '0;
    end else begin
      cap_mem_q    <= cap_mem_i;
      cap_status_q <= cap_status_i;
      cap_value_q  <= canonical(cap_value_i, FUSE_TABLE[cap_mem_i]);
    end
  end

  // Compare
  assign cap_present  = FUSE_TABLE[cap_mem_q].present;
  assign cap_repaired = compare_q && (cap_status_q == SIG_REPAIRED);
  assign cap_read     = cap_repaired && cap_present;
  assign cap_differs  = !valid_q[cap_mem_q] || (rf_rdata != cap_value_q);
  assign write_d      = cap_read && cap_differs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      compare_q <= cap_take;
      write_q   <= write_d;
    end
  end

  assign cap_busy_o        = compare_q || write_q;
  assign ev_unrepairable_o = compare_q && (cap_status_q == SIG_UNREPAIRABLE);
  assign ev_absent_o       = cap_repaired && !cap_present;

  // ===========================================================================
  // Register file
  // ===========================================================================
  logic                      rf_we;
  logic       [MEM_ID_W-1:0] rf_waddr;
  cm_repair_t                rf_wdata;
  logic                      rf_re;
  logic       [MEM_ID_W-1:0] rf_raddr;
  logic                      read_blocked;

  assign rf_we        = write_q || rec_valid_i;
  assign rf_waddr     = write_q ? cap_mem_q : rec_mem_i;
  assign rf_wdata     = write_q ? cap_value_q : rec_value_i;

  // Capture first, then any entry but the one written in this cycle
  assign read_blocked = cap_read || (rf_we && (rf_waddr == rd_mem_i));
  assign rd_gnt_o     = rd_req_i && !read_blocked;
  assign rf_re        = cap_read || rd_gnt_o;
  assign rf_raddr     = cap_read ? cap_mem_q : rd_mem_i;

  // The last written data is not needed here
  // verilator lint_off PINCONNECTEMPTY
  cm_rf_1r1w #(
      .DEPTH(NUM_MEMS),
      .WIDTH(REPAIR_W)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .we_i     (rf_we),
      .waddr_i  (rf_waddr),
      .wdata_i  (rf_wdata),
      .re_i     (rf_re),
      .raddr_i  (rf_raddr),
      .rdata_o  (rf_rdata),
      .wdata_q_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Entry flags
  // ===========================================================================
  // A capture write sets pending after the distributor's take is applied, so
  // it wins over a take of the same entry in the same cycle. Captures and
  // records never write in the same cycle, so both share the write decode.
  // Records come only after the load's clear, with every dirty bit clear, so
  // a record leaves dirty as it is.
  logic [NUM_MEMS-1:0] write_set;
  logic [NUM_MEMS-1:0] cap_set;
  logic [NUM_MEMS-1:0] take_clear;
  logic [NUM_MEMS-1:0] clean_clear;
  logic [NUM_MEMS-1:0] valid_d;
  logic [NUM_MEMS-1:0] dirty_d;
  logic [NUM_MEMS-1:0] dirty_q;
  logic [NUM_MEMS-1:0] pending_d;
  logic [NUM_MEMS-1:0] pending_q;

  assign write_set   = rf_we ? entry_bit(rf_waddr) : '0;
  assign cap_set     = write_q ? write_set : '0;
  assign take_clear  = take_i ? entry_bit(take_mem_i) : '0;
  assign clean_clear = clean_i ? clean_mask_i : '0;

  always_comb begin
    if (clear_i) begin
      valid_d   = '0;
      dirty_d   = '0;
      pending_d = '0;
    end else begin
      valid_d   = valid_q | write_set;
      dirty_d   = (dirty_q & ~clean_clear) | cap_set;
      pending_d = (pending_q & ~take_clear) | cap_set | (pend_all_i ? valid_d : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      dirty_q   <= '0;
      pending_q <= '0;
    end else begin
      valid_q   <= valid_d;
      dirty_q   <= dirty_d;
      pending_q <= pending_d;
    end
  end

  assign valid_o = valid_q;
  assign dirty_o = dirty_q;
  assign pending_o = pending_q;

  // ===========================================================================
  // Read port
  // ===========================================================================
  // The value is raw. Only the register port reads entries that are not
  // valid, and it shows their value as zero.
  assign rd_entry_o = '{
          pending: pending_q[rd_mem_i],
          dirty: dirty_q[rd_mem_i],
          valid: valid_q[rd_mem_i],
          value: rf_rdata
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Capture source
  `CM_ASSERT_HANDSHAKE(a_cap_source, cap_valid_i, cap_ready_o, {
                       cap_mem_i, cap_status_i, cap_value_i}, clk_i, rst_ni)

  // Capture bound: one compare cycle, then at most one write cycle
  `CM_ASSERT(a_compare_one_cycle, compare_q |=> !compare_q, clk_i, rst_ni)
  `CM_ASSERT(a_ready_again, !cap_ready_o |=> cap_ready_o, clk_i, rst_ni)
  `CM_ASSERT(a_capture_written, cap_take |=> compare_q ##1 cap_ready_o ##1 !write_q, clk_i, rst_ni)
  `CM_ASSERT(a_stages_apart, !(compare_q && write_q), clk_i, rst_ni)

  // Controller order: captures settle before a clear, none during the record pass
  `CM_ASSERT(a_clear_no_capture, clear_i |-> !cap_busy_o && !cap_take, clk_i, rst_ni)
  `CM_ASSERT(a_record_no_capture, rec_valid_i |-> !cap_busy_o, clk_i, rst_ni)
  `CM_ASSERT(a_record_canonical,
             rec_valid_i |-> FUSE_TABLE[rec_mem_i].present && (rec_value_i == canonical(
             rec_value_i, FUSE_TABLE[rec_mem_i])), clk_i, rst_ni)
  `CM_ASSERT(a_take_pending, take_i |-> pending_q[take_mem_i], clk_i, rst_ni)

  // Read port
  `CM_ASSERT(a_grant_request, rd_gnt_o |-> rd_req_i, clk_i, rst_ni)
  `CM_ASSERT(a_grant_not_written, rd_gnt_o |-> !(rf_we && (rf_waddr == rd_mem_i)), clk_i, rst_ni)
  `CM_ASSERT(a_compare_not_written, cap_read |-> !rf_we, clk_i, rst_ni)

  // Flags
  `CM_ASSERT(a_dirty_valid, (dirty_q & ~valid_q) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_pending_valid, (pending_q & ~valid_q) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_capture_pending_wins, write_q && !clear_i |=> pending_q[$past(cap_mem_q)], clk_i,
             rst_ni)
  `CM_ASSERT(a_valid_present, (valid_q & ~MEM_PRESENT) == '0, clk_i, rst_ni)
  `CM_ASSERT(a_writes_apart, !(write_q && rec_valid_i), clk_i, rst_ni)
  `CM_ASSERT(a_record_not_dirty, rec_valid_i |-> dirty_q == '0, clk_i, rst_ni)

  // Outputs known
  `CM_ASSERT_KNOWN(a_ready_known, cap_ready_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_busy_known, cap_busy_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_grant_known, rd_gnt_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_events_known, {ev_unrepairable_o, ev_absent_o}, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_flags_known, {valid_q, dirty_q, pending_q}, clk_i, rst_ni)

  `CM_COVER(c_capture_same_value, cap_read && !cap_differs, clk_i, rst_ni)
  `CM_COVER(c_read_blocked_by_write, rd_req_i && !cap_read && rf_we && (rf_waddr == rd_mem_i),
            clk_i, rst_ni)
  `CM_COVER(c_capture_back_to_back, write_q && cap_take, clk_i, rst_ni)
  `CM_COVER(c_absent, ev_absent_o, clk_i, rst_ni)
  `CM_COVER(c_unrepairable, ev_unrepairable_o, clk_i, rst_ni)

endmodule
