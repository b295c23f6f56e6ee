// =============================================================================
// cm_mbist_regs.sv : APB4 register port and start logic
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_regs
  import cm_mbist_pkg::*;
#(
    parameter cm_mem_table_t MEM_TABLE = cm_mbist_chip_pkg::CHIP_MEM_TABLE
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The only synchronous use is the disable condition of the assertions.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Reset pin, read by the APB assertions only
    input logic rst_pin_ni,

    // APB4 slave
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    // Protection attributes carry no meaning for this block.
    // verilator lint_off UNUSEDSIGNAL
    (* unused *)
    input  logic [       2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DW-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    output logic              irq_o,

    // Production start pin, asynchronous
    input logic start_pin_i,

    // Sequencer control
    output cm_cfg_t cfg_o,
    output logic    start_o,
    output logic    abort_o,

    // Microcode store access
    output logic                       ucode_we_o,
    output logic        [UCODE_AW-1:0] ucode_addr_o,
    output cm_uc_word_t                ucode_wdata_o,
    input  cm_uc_word_t                ucode_rdata_i,

    // Run status and results
    input cm_status_t                   status_i,
    input cm_result_e    [NUM_MEMS-1:0] result_i,
    input cm_signature_t                last_sig_i,
    input logic          [         3:0] spare_health_i,

    // Diagnosis events
    input logic ev_fail_i,
    input logic ev_record_i,
    input logic ev_partial_i,
    input logic ev_group_i
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [APB_AW-1:0] OFS_CTRL = 12'h000;
  localparam logic [APB_AW-1:0] OFS_CMD = 12'h004;
  localparam logic [APB_AW-1:0] OFS_MEM_EN = 12'h008;
  localparam logic [APB_AW-1:0] OFS_PAUSE_LEN = 12'h00C;
  localparam logic [APB_AW-1:0] OFS_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] OFS_ERROR = 12'h014;
  localparam logic [APB_AW-1:0] OFS_IRQ_EN = 12'h018;
  localparam logic [APB_AW-1:0] OFS_IRQ_STATUS = 12'h01C;
  localparam logic [APB_AW-1:0] OFS_RESULT0 = 12'h020;
  localparam logic [APB_AW-1:0] OFS_RESULT1 = 12'h024;
  localparam logic [APB_AW-1:0] OFS_SIG0 = 12'h028;
  localparam logic [APB_AW-1:0] OFS_SIG1 = 12'h02C;
  localparam logic [APB_AW-1:0] OFS_SPARE = 12'h030;
  localparam logic [APB_AW-1:0] OFS_FAIL_CNT = 12'h034;
  localparam logic [APB_AW-1:0] OFS_REC_CNT = 12'h038;
  localparam logic [APB_AW-1:0] OFS_PART_CNT = 12'h03C;
  localparam logic [APB_AW-1:0] OFS_GRP_CNT = 12'h040;
  localparam logic [APB_AW-1:0] OFS_ID = 12'h044;
  localparam logic [APB_AW-1:0] OFS_UCODE = 12'h100;

  localparam int unsigned UCODE_LSB = UCODE_AW + 2;

  // Field widths and reset values
  localparam int unsigned CTRL_W = 4;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned NUM_CNT = 4;
  localparam int unsigned SPARE_W = 4;
  localparam int unsigned SIG_W = $bits(cm_signature_t);
  localparam int unsigned RESULT_W = $bits(cm_result_e);
  localparam int unsigned RESULT_PER = APB_DW / RESULT_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned MEM_EN_LANES = NUM_MEMS / BYTE_W;
  localparam int unsigned PAUSE_LANES = PAUSE_W / BYTE_W;

  localparam logic [CTRL_W-1:0] CTRL_RESET = 4'h4;
  localparam logic [PAUSE_W-1:0] PAUSE_LEN_RESET = 24'h00_0400;

  // Field positions
  localparam int unsigned CTRL_MODE = 0;
  localparam int unsigned CTRL_ALG = 1;
  localparam int unsigned CTRL_REPAIR_EN = 2;
  localparam int unsigned CTRL_SPARE_EN = 3;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_GO = 2;
  localparam int unsigned STATUS_ABORTED = 3;
  localparam int unsigned STATUS_CUR_MEM = 4;
  localparam int unsigned STATUS_PHASE = 12;
  localparam int unsigned CMD_START = 0;
  localparam int unsigned CMD_ABORT = 1;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned CNT_FAIL = 0;
  localparam int unsigned CNT_RECORD = 1;
  localparam int unsigned CNT_PART = 2;
  localparam int unsigned CNT_GROUP = 3;

  // Present memories of the table
  function automatic logic [NUM_MEMS-1:0] present_mask(cm_mem_table_t mem_table);
    logic [NUM_MEMS-1:0] mask;
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      mask[i] = mem_table[i].present;
    end
    return mask;
  endfunction

  localparam logic [NUM_MEMS-1:0] MEM_PRESENT = present_mask(MEM_TABLE);

  // ===========================================================================
  // APB access phase
  // ===========================================================================
  // access_q marks the second cycle of the access phase, the only one with
  // PREADY high. Decode, write effects and read data all happen in the first.
  logic access_q;
  logic access_first;

  assign access_first = psel_i && penable_i && !access_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
    end else begin
      access_q <= access_first;
    end
  end

  // ===========================================================================
  // Start pin
  // ===========================================================================
  logic start_pin_sync;
  logic start_pin_q;
  logic start_pin_rise;

  // Synchronizer and edge detector reset high, so a pin held high through
  // reset does not start a run.
  cm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_start_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (start_pin_i),
      .q_o   (start_pin_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pin_q <= 1'b1;
    end else begin
      start_pin_q <= start_pin_sync;
    end
  end

  assign start_pin_rise = start_pin_sync && !start_pin_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [APB_AW-1:0] word_addr;
  logic              hit_ctrl;
  logic              hit_cmd;
  logic              hit_mem_en;
  logic              hit_pause_len;
  logic              hit_irq_en;
  logic              hit_irq_status;
  logic              hit_ucode;
  logic              hit_read_only;
  logic              hit_config;
  logic              mapped;

  // Byte lanes come from PSTRB, so the two low address bits are ignored.
  assign word_addr = {paddr_i[APB_AW-1:2], 2'b00};

  assign hit_ctrl = word_addr == OFS_CTRL;
  assign hit_cmd = word_addr == OFS_CMD;
  assign hit_mem_en = word_addr == OFS_MEM_EN;
  assign hit_pause_len = word_addr == OFS_PAUSE_LEN;
  assign hit_irq_en = word_addr == OFS_IRQ_EN;
  assign hit_irq_status = word_addr == OFS_IRQ_STATUS;
  assign hit_ucode = paddr_i[APB_AW-1:UCODE_LSB] == OFS_UCODE[APB_AW-1:UCODE_LSB];

  assign hit_read_only = word_addr inside {OFS_STATUS, OFS_ERROR, OFS_RESULT0, OFS_RESULT1,
                                           OFS_SIG0, OFS_SIG1, OFS_SPARE, OFS_FAIL_CNT,
                                           OFS_REC_CNT, OFS_PART_CNT, OFS_GRP_CNT, OFS_ID};

  assign hit_config = hit_ctrl || hit_mem_en || hit_pause_len || hit_ucode;
  assign mapped = hit_config || hit_cmd || hit_irq_en || hit_irq_status || hit_read_only;

  // ===========================================================================
  // Access check
  // ===========================================================================
  // A start from either source counts as busy until the sequencer shows busy,
  // so a configuration write is either in place before start_o or refused.
  logic              start_q;
  logic              busy;
  logic              cmd_start;
  logic              cmd_abort;
  logic              access_error;
  logic              write_ok;
  logic [CTRL_W-1:0] lane0_mask;

  assign busy      = status_i.busy || start_q;
  assign cmd_start = pwdata_i[CMD_START] && pstrb_i[0];
  assign cmd_abort = pwdata_i[CMD_ABORT] && pstrb_i[0];

  always_comb begin
    access_error = 1'b0;
    if (!mapped) begin
      access_error = 1'b1;
    end else if (pwrite_i) begin
      access_error = hit_read_only || (hit_config && busy) || (hit_cmd && cmd_start && busy);
    end
  end

  assign write_ok   = access_first && pwrite_i && !access_error;

  // CTRL, IRQ_EN and IRQ_STATUS sit in byte lane 0
  assign lane0_mask = {CTRL_W{pstrb_i[0]}};

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  logic [CTRL_W-1:0]   ctrl_d;
  logic [CTRL_W-1:0]   ctrl_q;
  logic [NUM_MEMS-1:0] mem_en;
  logic [PAUSE_W-1:0]  pause_len;
  logic [IRQ_W-1:0]    irq_en_d;
  logic [IRQ_W-1:0]    irq_en_q;

  always_comb begin
    ctrl_d   = ctrl_q;
    irq_en_d = irq_en_q;

    if (write_ok && hit_ctrl) begin
      ctrl_d = (ctrl_q & ~lane0_mask) | (pwdata_i[CTRL_W-1:0] & lane0_mask);
    end

    if (write_ok && hit_irq_en) begin
      irq_en_d = (irq_en_q & ~lane0_mask[IRQ_W-1:0]) | (pwdata_i[IRQ_W-1:0] & lane0_mask[IRQ_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q   <= CTRL_RESET;
      irq_en_q <= '0;
    end else begin
      ctrl_q   <= ctrl_d;
      irq_en_q <= irq_en_d;
    end
  end

  // Byte lanes of MEM_EN and PAUSE_LEN, each behind its own clock gate. Every
  // clock gate also opens in reset, because a simulator applies a reset that
  // is low from time zero only at a clock edge.
  for (genvar b = 0; b < MEM_EN_LANES; b++) begin : g_mem_en_lane
    localparam logic [BYTE_W-1:0] PRESENT = MEM_PRESENT[BYTE_W*b+:BYTE_W];

    logic lane_we;

    assign lane_we = write_ok && hit_mem_en && pstrb_i[b];

    cm_gated_reg #(
        .WIDTH      (BYTE_W),
        .RESET_VALUE(PRESENT)
    ) u_lane (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (lane_we || !rst_ni),
        .d_i   (pwdata_i[BYTE_W*b+:BYTE_W] & PRESENT),
        .q_o   (mem_en[BYTE_W*b+:BYTE_W])
    );
  end

  for (genvar b = 0; b < PAUSE_LANES; b++) begin : g_pause_lane
    logic lane_we;

    assign lane_we = write_ok && hit_pause_len && pstrb_i[b];

    cm_gated_reg #(
        .WIDTH      (BYTE_W),
        .RESET_VALUE(PAUSE_LEN_RESET[BYTE_W*b+:BYTE_W])
    ) u_lane (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (lane_we || !rst_ni),
        .d_i   (pwdata_i[BYTE_W*b+:BYTE_W]),
        .q_o   (pause_len[BYTE_W*b+:BYTE_W])
    );
  end

  assign cfg_o = '{
          pause_len: pause_len,
          mem_en: mem_en,
          spare_en: ctrl_q[CTRL_SPARE_EN],
          repair_en: ctrl_q[CTRL_REPAIR_EN],
          alg: cm_alg_e'(ctrl_q[CTRL_ALG]),
          mode: cm_mode_e'(ctrl_q[CTRL_MODE])
      };

  // ===========================================================================
  // Microcode store window
  // ===========================================================================
  assign ucode_we_o = write_ok && hit_ucode && pstrb_i[0];
  assign ucode_addr_o = paddr_i[UCODE_LSB-1:2];
  assign ucode_wdata_o = cm_uc_word_t'(pwdata_i[UCODE_W-1:0]);

  // ===========================================================================
  // Start and abort
  // ===========================================================================
  // Both pulses leave a flop and line up with PREADY of the CMD write. A late
  // abort is dropped when the run has ended meanwhile.
  logic start_d;
  logic abort_d;
  logic abort_q;

  assign start_d = !busy && (start_pin_rise || (write_ok && hit_cmd && cmd_start));
  assign abort_d = busy && write_ok && hit_cmd && cmd_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= start_d;
      abort_q <= abort_d;
    end
  end

  assign start_o = start_q;
  assign abort_o = abort_q && status_i.busy;

  // ===========================================================================
  // Diagnosis counters
  // ===========================================================================
  // Each counter clocks only when it clears or steps
  logic [NUM_CNT-1:0]            count_event;
  logic [NUM_CNT-1:0][CNT_W-1:0] count;

  assign count_event[CNT_FAIL]   = ev_fail_i;
  assign count_event[CNT_RECORD] = ev_record_i;
  assign count_event[CNT_PART]   = ev_partial_i;
  assign count_event[CNT_GROUP]  = ev_group_i;

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_count
    logic count_we;

    assign count_we = start_q || (count_event[c] && !(&count[c]));

    cm_gated_reg #(
        .WIDTH(CNT_W)
    ) u_count (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (count_we || !rst_ni),
        .d_i   (start_q ? '0 : count[c] + 1'b1),
        .q_o   (count[c])
    );
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  logic             done_q;
  logic             done_rise;
  logic             irq_write;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_status_q;
  logic             irq_q;

  assign done_rise = status_i.done && !done_q;

  assign irq_set[IRQ_DONE] = done_rise;
  assign irq_set[IRQ_ERROR] = done_rise && (status_i.err != '0);

  assign irq_write    = write_ok && hit_irq_status;
  assign irq_clear    = pwdata_i[IRQ_W-1:0] & lane0_mask[IRQ_W-1:0] & {IRQ_W{irq_write}};
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      done_q       <= status_i.done;
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_en_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [APB_DW-1:0] read_data;
  logic [APB_DW-1:0] prdata_q;
  logic              pslverr_q;

  always_comb begin
    read_data = '0;
    if (hit_ucode) begin
      read_data[UCODE_W-1:0] = ucode_rdata_i;
    end else begin
      case (word_addr)
        OFS_CTRL:       read_data[CTRL_W-1:0] = ctrl_q;
        OFS_MEM_EN:     read_data[NUM_MEMS-1:0] = mem_en;
        OFS_PAUSE_LEN:  read_data[PAUSE_W-1:0] = pause_len;
        OFS_STATUS: begin
          read_data[STATUS_BUSY]                     = status_i.busy;
          read_data[STATUS_DONE]                     = status_i.done;
          read_data[STATUS_GO]                       = status_i.go;
          read_data[STATUS_ABORTED]                  = status_i.aborted;
          read_data[STATUS_CUR_MEM+:MEM_ID_W]        = status_i.cur_mem;
          read_data[STATUS_PHASE+:$bits(cm_phase_e)] = status_i.phase;
        end
        OFS_ERROR:      read_data[ERR_W-1:0] = status_i.err;
        OFS_IRQ_EN:     read_data[IRQ_W-1:0] = irq_en_q;
        OFS_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
        OFS_RESULT0:    read_data = APB_DW'(result_i[RESULT_PER-1:0]);
        OFS_RESULT1:    read_data = APB_DW'(result_i[NUM_MEMS-1:RESULT_PER]);
        OFS_SIG0:       read_data = last_sig_i[APB_DW-1:0];
        OFS_SIG1:       read_data[SIG_W-APB_DW-1:0] = last_sig_i[SIG_W-1:APB_DW];
        OFS_SPARE:      read_data[SPARE_W-1:0] = spare_health_i;
        OFS_FAIL_CNT:   read_data = count[CNT_FAIL];
        OFS_REC_CNT:    read_data = count[CNT_RECORD];
        OFS_PART_CNT:   read_data = count[CNT_PART];
        OFS_GRP_CNT:    read_data = count[CNT_GROUP];
        OFS_ID:         read_data = BLOCK_ID;
        default:        read_data = '0;
      endcase
    end
  end

  // The read data register loads in every cycle, without an enable. Its value
  // is the one decoded in the first access cycle whenever PREADY is high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= read_data;
      pslverr_q <= access_first && access_error;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = access_q;
  assign pslverr_o = pslverr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_STATIC_ASSERT(s_ucode_window, OFS_UCODE[UCODE_LSB-1:0] == '0)
  `CM_STATIC_ASSERT(s_result_split, NUM_MEMS == 2 * RESULT_PER)
  `CM_STATIC_ASSERT(s_lane0_fields, IRQ_W <= CTRL_W && CTRL_W <= BYTE_W)
  `CM_STATIC_ASSERT(s_lanes_whole, NUM_MEMS % BYTE_W == 0 && PAUSE_W % BYTE_W == 0)

  // APB master, off from the pin's fall, because a master reset by the same
  // pin may leave its transfer before the internal reset asserts
  `CM_ASSERT(a_apb_enable_with_select, penable_i |-> psel_i, clk_i, rst_ni && rst_pin_ni)
  `CM_ASSERT(a_apb_setup_first, psel_i && $rose(penable_i) |-> $past(psel_i && !penable_i), clk_i,
             rst_ni && rst_pin_ni)
  `CM_ASSERT(a_apb_setup_hold, psel_i && !penable_i |=> psel_i && penable_i && $stable(paddr_i)
                               && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i),
             clk_i, rst_ni && rst_pin_ni)
  `CM_ASSERT_HANDSHAKE(a_apb_access, psel_i && penable_i, pready_o, {
                       paddr_i, pwrite_i, pwdata_i, pstrb_i}, clk_i, rst_ni && rst_pin_ni)

  // One wait state
  `CM_ASSERT(a_pready_second, access_first |=> pready_o, clk_i, rst_ni)
  `CM_ASSERT(a_pready_access, pready_o |-> psel_i && penable_i && $past(access_first), clk_i,
             rst_ni && rst_pin_ni)
  `CM_ASSERT(a_pslverr_ready, pslverr_o |-> pready_o, clk_i, rst_ni)

  // Control pulses
  `CM_ASSERT(a_start_abort_exclusive, !(start_o && abort_o), clk_i, rst_ni)
  `CM_ASSERT(a_start_idle, start_o |-> !status_i.busy, clk_i, rst_ni)
  `CM_ASSERT(a_busy_after_start, start_o |=> status_i.busy, clk_i, rst_ni)
  `CM_ASSERT(a_abort_busy, abort_o |-> status_i.busy, clk_i, rst_ni)

  // No write effect with PSLVERR
  `CM_ASSERT(a_error_no_write,
             access_first && access_error |-> !write_ok && !ucode_we_o && !abort_d, clk_i, rst_ni)
  `CM_ASSERT(a_error_stable,
             pslverr_o |-> $stable(cfg_o) && $stable(irq_en_q) && !$past(ucode_we_o)
             && !abort_q && (($past(irq_status_q) & ~irq_status_q) == '0), clk_i, rst_ni)
  `CM_ASSERT(a_mem_en_present, (mem_en & ~MEM_PRESENT) == '0, clk_i, rst_ni)

  // Outputs known
  `CM_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_pslverr_known, pslverr_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_start_known, start_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_abort_known, abort_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_ucode_we_known, ucode_we_o, clk_i, rst_ni)

  `CM_COVER(c_start_pin_and_cmd, start_pin_rise && write_ok && hit_cmd && cmd_start, clk_i, rst_ni)
  `CM_COVER(c_irq_set_and_clear, (irq_set & irq_clear) != '0, clk_i, rst_ni)
  `CM_COVER(c_start_while_busy, access_first && pwrite_i && hit_cmd && cmd_start && busy, clk_i,
            rst_ni)

endmodule
