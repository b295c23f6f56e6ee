// =============================================================================
// cm_fuse_regs.sv : APB4 register port of the fuse controller
// =============================================================================

`include "cm_assert.svh"

module cm_fuse_regs
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter cm_fuse_table_t FUSE_TABLE        = cm_fuse_chip_pkg::CHIP_FUSE_TABLE,
    parameter int unsigned    T_READ_RESET      = 4,
    parameter int unsigned    T_PULSE_RESET     = 640,
    parameter int unsigned    T_SETUP_RESET     = 64,
    parameter int unsigned    T_HOLD_RESET      = 64,
    parameter int unsigned    PULSE_LIMIT_RESET = 3
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset as a plain signal
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Reset pin, read by the APB assertions only
    input logic rst_pin_ni,

    // APB4
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    output logic              irq_o,

    // Commands, one cycle each; LOAD, PROGRAM and RAW_READ only with SEQ idle
    output cm_fuse_cmd_t          cmd_o,
    output cm_fuse_timing_t       timing_o,
    output logic            [7:0] raw_word_o,
    output logic                  raw_margin_o,

    input cm_fuse_status_t status_i,
    input cm_fuse_err_t    err_set_i,
    input cm_fuse_event_t  event_i,

    // Image window: request held until done; error on a refused write
    output logic                          img_req_o,
    output logic                          img_write_o,
    output logic           [MEM_ID_W-1:0] img_mem_o,
    output cm_repair_t                    img_value_o,
    input  logic                          img_done_i,
    input  logic                          img_error_i,
    input  cm_fuse_entry_t                img_entry_i
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [APB_AW-1:0] OFS_ID = 12'h000;
  localparam logic [APB_AW-1:0] OFS_CMD = 12'h004;
  localparam logic [APB_AW-1:0] OFS_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] OFS_ERROR = 12'h00C;
  localparam logic [APB_AW-1:0] OFS_IRQ_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] OFS_IRQ_ENABLE = 12'h014;
  localparam logic [APB_AW-1:0] OFS_APPEND = 12'h018;
  localparam logic [APB_AW-1:0] OFS_LAST_LEN = 12'h01C;
  localparam logic [APB_AW-1:0] OFS_COUNT = 12'h020;
  localparam logic [APB_AW-1:0] OFS_PULSES = 12'h024;
  localparam logic [APB_AW-1:0] OFS_T_READ = 12'h028;
  localparam logic [APB_AW-1:0] OFS_T_PULSE = 12'h02C;
  localparam logic [APB_AW-1:0] OFS_T_PGM = 12'h030;
  localparam logic [APB_AW-1:0] OFS_T_LIMIT = 12'h034;
  localparam logic [APB_AW-1:0] OFS_RAW_ADDR = 12'h038;
  localparam logic [APB_AW-1:0] OFS_RAW_DATA = 12'h03C;
  localparam logic [APB_AW-1:0] OFS_IMAGE = 12'h100;

  // Windows: the sixteen registers, and two words per image entry
  localparam int unsigned REGS_LSB = 6;
  localparam int unsigned IMAGE_LSB = 8;
  localparam int unsigned IMAGE_HI_BIT = 2;
  localparam int unsigned IMAGE_MEM_LSB = 3;

  // Field widths
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned LANES = APB_DW / BYTE_W;
  localparam int unsigned CMD_W = 5;
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned WIDE_CNT_W = 16;
  localparam int unsigned RAW_ADDR_W = 9;
  localparam int unsigned STAGING_W = 32;
  localparam int unsigned HI_VALUE_W = REPAIR_W - STAGING_W;

  // Field positions
  localparam int unsigned CMD_LOAD = 0;
  localparam int unsigned CMD_PROGRAM = 1;
  localparam int unsigned CMD_DISTRIBUTE = 2;
  localparam int unsigned CMD_ABORT = 3;
  localparam int unsigned CMD_RAW_READ = 4;
  localparam int unsigned STATUS_SEQ = 0;
  localparam int unsigned STATUS_LOAD_DONE = 3;
  localparam int unsigned STATUS_LOAD_OK = 4;
  localparam int unsigned STATUS_PENDING = 5;
  localparam int unsigned STATUS_STRAY_END = 6;
  localparam int unsigned STATUS_DISCARDED = 7;
  localparam int unsigned STATUS_CLOSED = 8;
  localparam int unsigned STATUS_PGM_RESULT = 9;
  localparam int unsigned STATUS_RAW_VALID = 12;
  localparam int unsigned STATUS_FORMAT_LOCK = 13;
  localparam int unsigned IRQ_LOAD_END = 0;
  localparam int unsigned IRQ_PROGRAM_END = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_RAW_END = 3;
  localparam int unsigned COUNT_SESSIONS = 0;
  localparam int unsigned COUNT_RECORDS = 8;
  localparam int unsigned COUNT_UNREPAIRABLE = 16;
  localparam int unsigned PULSES_RETRIES = 16;
  localparam int unsigned T_PGM_HOLD = 16;
  localparam int unsigned RAW_MARGIN = 8;
  localparam int unsigned HI_VALID = 16;
  localparam int unsigned HI_DIRTY = 17;
  localparam int unsigned HI_PENDING = 18;

  // Present memories of the table
  function automatic logic [NUM_MEMS-1:0] present_mask(cm_fuse_table_t fuse_table);
    logic [NUM_MEMS-1:0] mask;
    for (int unsigned i = 0; i < NUM_MEMS; i++) begin
      mask[i] = fuse_table[i].present;
    end
    return mask;
  endfunction

  localparam logic [NUM_MEMS-1:0] MEM_PRESENT = present_mask(FUSE_TABLE);

  // ===========================================================================
  // APB access phase
  // ===========================================================================
  // An access runs from its first access cycle to the cycle before PREADY.
  // Register accesses take one cycle, image window accesses wait for the
  // image port. Read data and write effects belong to the access's last
  // cycle, which ends at the edge before PREADY rises.
  logic pready_q;
  logic access;

  assign access = psel_i && penable_i && !pready_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [  APB_AW-1:0] word_addr;
  logic                hit_regs;
  logic                hit_image;
  logic                image_hi;
  logic [MEM_ID_W-1:0] image_mem;
  logic                image_present;
  logic                image_port;
  logic                hit_cmd;
  logic                hit_timing;
  logic                hit_read_only;
  logic                mapped;

  // Byte lanes come from PSTRB, so the two low address bits are ignored.
  assign word_addr = {paddr_i[APB_AW-1:2], 2'b00};

  assign hit_regs = paddr_i[APB_AW-1:REGS_LSB] == '0;
  assign hit_image = paddr_i[APB_AW-1:IMAGE_LSB] == OFS_IMAGE[APB_AW-1:IMAGE_LSB];
  assign image_hi = paddr_i[IMAGE_HI_BIT];
  assign image_mem = paddr_i[IMAGE_MEM_LSB+:MEM_ID_W];
  assign image_present = MEM_PRESENT[image_mem];

  // Entry reads and IMAGE_HI writes of present memories use the image port
  assign image_port = hit_image && image_present && (!pwrite_i || image_hi);

  assign hit_cmd = word_addr == OFS_CMD;
  assign hit_timing = word_addr inside {OFS_T_READ, OFS_T_PULSE, OFS_T_PGM, OFS_T_LIMIT};
  assign hit_read_only = word_addr inside {OFS_ID, OFS_STATUS, OFS_APPEND, OFS_LAST_LEN,
                                           OFS_COUNT, OFS_PULSES, OFS_RAW_DATA};

  assign mapped = hit_regs || hit_image;

  // ===========================================================================
  // Access check
  // ===========================================================================
  // A start in flight counts as busy until the controller shows its sequence.
  // The flag resets high because the power-up load starts in the first cycle
  // after reset, before SEQ shows it.
  logic             start_q;
  logic             busy;
  logic [CMD_W-1:0] cmd_bits;
  logic             cmd_start;
  logic             cmd_multi;
  logic             cmd_busy;
  logic             access_error;
  logic             busy_set;
  logic             write_ok;
  logic [ERR_W-1:0] write_mask;

  assign busy = (status_i.seq != SEQ_IDLE) || start_q;

  // Byte lanes of the bits that a write sets or clears
  for (genvar i = 0; i < ERR_W; i++) begin : g_write_mask
    assign write_mask[i] = pstrb_i[i/BYTE_W];
  end

  assign cmd_bits = pwdata_i[CMD_W-1:0] & write_mask[CMD_W-1:0];
  assign cmd_start = cmd_bits[CMD_LOAD] || cmd_bits[CMD_PROGRAM] || cmd_bits[CMD_RAW_READ];
  assign cmd_multi = (cmd_bits[CMD_LOAD] && cmd_bits[CMD_PROGRAM])
                  || (cmd_bits[CMD_LOAD] && cmd_bits[CMD_RAW_READ])
                  || (cmd_bits[CMD_PROGRAM] && cmd_bits[CMD_RAW_READ]);
  assign cmd_busy = cmd_start && busy;

  always_comb begin
    access_error = 1'b0;
    if (!mapped) begin
      access_error = 1'b1;
    end else if (pwrite_i) begin
      access_error = hit_read_only || (hit_cmd && (cmd_multi || cmd_busy))
                  || (hit_timing && busy) || (hit_image && image_hi && !image_present);
    end
  end

  assign write_ok = access && pwrite_i && !image_port && !access_error;
  assign busy_set = access && pwrite_i && hit_cmd && !cmd_multi && cmd_busy;

  // ===========================================================================
  // Image window
  // ===========================================================================
  // Rarely written registers load through a clock gate per byte lane. The
  // gates also open in reset, because a simulator that sees the reset low
  // from the start, without a falling edge, loads the reset value only at a
  // clock edge.
  logic                 in_reset;
  logic [    LANES-1:0] lane_write;
  logic [STAGING_W-1:0] staging_q;

  assign in_reset   = !rst_ni;
  assign lane_write = write_ok ? pstrb_i : '0;

  for (genvar b = 0; b < STAGING_W / BYTE_W; b++) begin : g_staging
    cm_gated_reg #(
        .WIDTH(BYTE_W)
    ) u_lane (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (in_reset || (lane_write[b] && hit_image && !image_hi)),
        .d_i   (pwdata_i[BYTE_W*b+:BYTE_W]),
        .q_o   (staging_q[BYTE_W*b+:BYTE_W])
    );
  end

  assign img_req_o   = access && image_port;
  assign img_write_o = pwrite_i;
  assign img_mem_o   = image_mem;
  assign img_value_o = cm_repair_t'({pwdata_i[HI_VALUE_W-1:0], staging_q});

  // ===========================================================================
  // Commands
  // ===========================================================================
  // Pulses leave a flop and line up with PREADY of the CMD write. ABORT in
  // the same write as PROGRAM is dropped, since the sequence starts after it.
  cm_fuse_cmd_t cmd_d;
  cm_fuse_cmd_t cmd_q;
  logic         cmd_write;

  assign cmd_write = write_ok && hit_cmd;

  always_comb begin
    cmd_d = '0;
    if (cmd_write) begin
      cmd_d.load_start     = cmd_bits[CMD_LOAD];
      cmd_d.program_start  = cmd_bits[CMD_PROGRAM];
      cmd_d.distribute_req = cmd_bits[CMD_DISTRIBUTE];
      cmd_d.abort_req      = cmd_bits[CMD_ABORT] && !cmd_bits[CMD_PROGRAM];
      cmd_d.raw_start      = cmd_bits[CMD_RAW_READ];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q   <= '0;
      start_q <= 1'b1;
    end else begin
      cmd_q   <= cmd_d;
      start_q <= cmd_write && cmd_start;
    end
  end

  assign cmd_o = cmd_q;

  // ===========================================================================
  // Timing and raw address registers
  // ===========================================================================
  localparam logic [T_READ_W-1:0] T_READ_INIT = T_READ_W'(T_READ_RESET);
  localparam logic [T_PGM_W-1:0] T_PULSE_INIT = T_PGM_W'(T_PULSE_RESET);
  localparam logic [T_PGM_W-1:0] T_SETUP_INIT = T_PGM_W'(T_SETUP_RESET);
  localparam logic [T_PGM_W-1:0] T_HOLD_INIT = T_PGM_W'(T_HOLD_RESET);
  localparam logic [LIMIT_W-1:0] T_LIMIT_INIT = LIMIT_W'(PULSE_LIMIT_RESET);
  localparam int unsigned HOLD_LANE = T_PGM_HOLD / BYTE_W;
  localparam int unsigned MARGIN_LANE = RAW_MARGIN / BYTE_W;

  logic [  T_READ_W-1:0] t_read_q;
  logic [   T_PGM_W-1:0] t_pulse_q;
  logic [   T_PGM_W-1:0] t_setup_q;
  logic [   T_PGM_W-1:0] t_hold_q;
  logic [   LIMIT_W-1:0] t_limit_q;
  logic [RAW_ADDR_W-1:0] raw_addr_q;

  // Read strobe and pulse limit
  cm_gated_reg #(
      .WIDTH      (T_READ_W),
      .RESET_VALUE(T_READ_INIT)
  ) u_t_read (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (in_reset || (lane_write[0] && (word_addr == OFS_T_READ))),
      .d_i   (pwdata_i[T_READ_W-1:0]),
      .q_o   (t_read_q)
  );

  cm_gated_reg #(
      .WIDTH      (LIMIT_W),
      .RESET_VALUE(T_LIMIT_INIT)
  ) u_t_limit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (in_reset || (lane_write[0] && (word_addr == OFS_T_LIMIT))),
      .d_i   (pwdata_i[LIMIT_W-1:0]),
      .q_o   (t_limit_q)
  );

  // Pulse, setup and hold
  for (genvar b = 0; b < T_PGM_W / BYTE_W; b++) begin : g_t_pgm
    cm_gated_reg #(
        .WIDTH      (BYTE_W),
        .RESET_VALUE(T_PULSE_INIT[BYTE_W*b+:BYTE_W])
    ) u_pulse (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (in_reset || (lane_write[b] && (word_addr == OFS_T_PULSE))),
        .d_i   (pwdata_i[BYTE_W*b+:BYTE_W]),
        .q_o   (t_pulse_q[BYTE_W*b+:BYTE_W])
    );

    cm_gated_reg #(
        .WIDTH      (BYTE_W),
        .RESET_VALUE(T_SETUP_INIT[BYTE_W*b+:BYTE_W])
    ) u_setup (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (in_reset || (lane_write[b] && (word_addr == OFS_T_PGM))),
        .d_i   (pwdata_i[BYTE_W*b+:BYTE_W]),
        .q_o   (t_setup_q[BYTE_W*b+:BYTE_W])
    );

    cm_gated_reg #(
        .WIDTH      (BYTE_W),
        .RESET_VALUE(T_HOLD_INIT[BYTE_W*b+:BYTE_W])
    ) u_hold (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (in_reset || (lane_write[HOLD_LANE+b] && (word_addr == OFS_T_PGM))),
        .d_i   (pwdata_i[T_PGM_HOLD+BYTE_W*b+:BYTE_W]),
        .q_o   (t_hold_q[BYTE_W*b+:BYTE_W])
    );
  end

  // Raw word address and margin select
  cm_gated_reg #(
      .WIDTH(RAW_MARGIN)
  ) u_raw_word (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (in_reset || (lane_write[0] && (word_addr == OFS_RAW_ADDR))),
      .d_i   (pwdata_i[RAW_MARGIN-1:0]),
      .q_o   (raw_addr_q[RAW_MARGIN-1:0])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_addr_q[RAW_MARGIN] <= 1'b0;
    end else if (lane_write[MARGIN_LANE] && (word_addr == OFS_RAW_ADDR)) begin
      raw_addr_q[RAW_MARGIN] <= pwdata_i[RAW_MARGIN];
    end
  end

  assign timing_o = '{
          pulse_limit: t_limit_q,
          hold: t_hold_q,
          setup: t_setup_q,
          pulse: t_pulse_q,
          read: t_read_q
      };

  assign raw_word_o = raw_addr_q[RAW_MARGIN-1:0];
  assign raw_margin_o = raw_addr_q[RAW_MARGIN];

  // ===========================================================================
  // Error causes and interrupt
  // ===========================================================================
  // A cause or event in the cycle of a write-one-to-clear of its bit wins.
  cm_fuse_err_t             err_new;
  cm_fuse_err_t             err_clear;
  cm_fuse_err_t             err_q;
  logic         [IRQ_W-1:0] irq_set;
  logic         [IRQ_W-1:0] irq_clear;
  logic         [IRQ_W-1:0] irq_status_d;
  logic         [IRQ_W-1:0] irq_status_q;
  logic         [IRQ_W-1:0] irq_enable_d;
  logic         [IRQ_W-1:0] irq_enable_q;
  logic                     irq_q;
  logic         [ERR_W-1:0] write_data;

  assign write_data = pwdata_i[ERR_W-1:0] & write_mask[ERR_W-1:0];

  always_comb begin
    err_new           = err_set_i;
    err_new[ERR_BUSY] = err_set_i[ERR_BUSY] || busy_set;
  end

  assign err_clear = (write_ok && (word_addr == OFS_ERROR)) ? write_data[ERR_W-1:0] : '0;

  assign irq_set[IRQ_LOAD_END] = event_i.load_end;
  assign irq_set[IRQ_PROGRAM_END] = event_i.program_end;
  assign irq_set[IRQ_ERROR] = err_new != '0;
  assign irq_set[IRQ_RAW_END] = event_i.raw_end;

  assign irq_clear = (write_ok && (word_addr == OFS_IRQ_STATUS)) ? write_data[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  assign irq_enable_d = (write_ok && (word_addr == OFS_IRQ_ENABLE))
                      ? (irq_enable_q & ~write_mask[IRQ_W-1:0]) | write_data[IRQ_W-1:0]
                      : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_q        <= (err_q & ~err_clear) | err_new;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= (irq_status_d & irq_enable_d) != '0;
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Counters
  // ===========================================================================
  // All saturate. SESSIONS and RECORDS restart with every load.
  logic [     CNT_W-1:0] sessions_q;
  logic [     CNT_W-1:0] records_q;
  logic [       CNT_W:0] records_sum;
  logic [     CNT_W-1:0] unrepairable_q;
  logic [WIDE_CNT_W-1:0] pulses_q;
  logic [WIDE_CNT_W-1:0] retries_q;

  assign records_sum = {1'b0, records_q} + (CNT_W + 1)'(event_i.records);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sessions_q <= '0;
      records_q  <= '0;
    end else if (event_i.load_start) begin
      sessions_q <= '0;
      records_q  <= '0;
    end else begin
      if (event_i.session && !(&sessions_q)) begin
        sessions_q <= sessions_q + 1'b1;
      end
      records_q <= records_sum[CNT_W] ? '1 : records_sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrepairable_q <= '0;
      pulses_q       <= '0;
      retries_q      <= '0;
    end else begin
      if (event_i.unrepairable && !(&unrepairable_q)) begin
        unrepairable_q <= unrepairable_q + 1'b1;
      end
      if (event_i.pulse && !(&pulses_q)) begin
        pulses_q <= pulses_q + 1'b1;
      end
      if (event_i.retry && !(&retries_q)) begin
        retries_q <= retries_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic       [APB_DW-1:0] read_data;
  cm_repair_t              image_value;

  // An entry without a repair reads as zero, since its latches were never
  // written after power-up or still hold a value that a load cleared.
  assign image_value = img_entry_i.valid ? img_entry_i.value : '0;

  // Register words, selected by the word address within the window
  localparam int unsigned REG_WORDS = 1 << (REGS_LSB - 2);

  logic [APB_DW-1:0] reg_word[REG_WORDS];

  // Only the word bits of a register offset select its word
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned word_index(logic [APB_AW-1:0] offset);
    return 32'(offset[REGS_LSB-1:2]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned w = 0; w < REG_WORDS; w++) begin
      reg_word[w] = '0;
    end

    reg_word[word_index(OFS_ID)] = BLOCK_ID;

    reg_word[word_index(OFS_STATUS)][STATUS_SEQ+:$bits(cm_fuse_seq_e)] = status_i.seq;
    reg_word[word_index(OFS_STATUS)][STATUS_LOAD_DONE] = status_i.load_done;
    reg_word[word_index(OFS_STATUS)][STATUS_LOAD_OK] = status_i.load_ok;
    reg_word[word_index(OFS_STATUS)][STATUS_PENDING] = status_i.pending;
    reg_word[word_index(OFS_STATUS)][STATUS_STRAY_END] = status_i.stray_end;
    reg_word[word_index(OFS_STATUS)][STATUS_DISCARDED] = status_i.discarded;
    reg_word[word_index(OFS_STATUS)][STATUS_CLOSED] = status_i.closed;
    reg_word[word_index(OFS_STATUS)][STATUS_PGM_RESULT+:$bits(cm_fuse_pgm_result_e)] =
        status_i.pgm_result;
    reg_word[word_index(OFS_STATUS)][STATUS_RAW_VALID] = status_i.raw_valid;
    reg_word[word_index(OFS_STATUS)][STATUS_FORMAT_LOCK] = status_i.format_lock;

    reg_word[word_index(OFS_ERROR)][ERR_W-1:0] = err_q;
    reg_word[word_index(OFS_IRQ_STATUS)][IRQ_W-1:0] = irq_status_q;
    reg_word[word_index(OFS_IRQ_ENABLE)][IRQ_W-1:0] = irq_enable_q;
    reg_word[word_index(OFS_APPEND)][$bits(status_i.append_ptr)-1:0] = status_i.append_ptr;
    reg_word[word_index(OFS_LAST_LEN)][LEN_W-1:0] = status_i.last_len;

    reg_word[word_index(OFS_COUNT)][COUNT_SESSIONS+:CNT_W] = sessions_q;
    reg_word[word_index(OFS_COUNT)][COUNT_RECORDS+:CNT_W] = records_q;
    reg_word[word_index(OFS_COUNT)][COUNT_UNREPAIRABLE+:CNT_W] = unrepairable_q;
    reg_word[word_index(OFS_PULSES)][WIDE_CNT_W-1:0] = pulses_q;
    reg_word[word_index(OFS_PULSES)][PULSES_RETRIES+:WIDE_CNT_W] = retries_q;

    reg_word[word_index(OFS_T_READ)][T_READ_W-1:0] = t_read_q;
    reg_word[word_index(OFS_T_PULSE)][T_PGM_W-1:0] = t_pulse_q;
    reg_word[word_index(OFS_T_PGM)] = {t_hold_q, t_setup_q};
    reg_word[word_index(OFS_T_LIMIT)][LIMIT_W-1:0] = t_limit_q;
    reg_word[word_index(OFS_RAW_ADDR)][RAW_ADDR_W-1:0] = raw_addr_q;
    reg_word[word_index(OFS_RAW_DATA)][WORD_W-1:0] = status_i.raw_data;
  end

  always_comb begin
    read_data = '0;
    if (image_port) begin
      if (image_hi) begin
        read_data[HI_VALUE_W-1:0] = image_value[REPAIR_W-1:STAGING_W];
        read_data[HI_VALID]       = img_entry_i.valid;
        read_data[HI_DIRTY]       = img_entry_i.dirty;
        read_data[HI_PENDING]     = img_entry_i.pending;
      end else begin
        read_data = image_value[STAGING_W-1:0];
      end
    end else if (!access_error && hit_regs) begin
      read_data = reg_word[paddr_i[REGS_LSB-1:2]];
    end
  end

  // The read data register loads in every cycle, without an enable. The
  // cycle before PREADY is always the access's last cycle, so PREADY finds
  // the data decoded there.
  logic pready_d;
  logic pslverr_d;
  logic [APB_DW-1:0] prdata_q;
  logic pslverr_q;

  assign pready_d = access && (!image_port || img_done_i);
  assign pslverr_d = access && (image_port ? (img_done_i && img_error_i && pwrite_i) : access_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= read_data;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `CM_STATIC_ASSERT(s_image_window, OFS_IMAGE[IMAGE_LSB-1:0] == '0)
  `CM_STATIC_ASSERT(s_image_words, IMAGE_LSB == IMAGE_MEM_LSB + MEM_ID_W)
  `CM_STATIC_ASSERT(s_regs_window, OFS_RAW_DATA < (1 << REGS_LSB))
  `CM_STATIC_ASSERT(s_staging_split, HI_VALUE_W <= HI_VALID)
  `CM_STATIC_ASSERT(s_timing_lanes, (T_PGM_W % BYTE_W == 0) && (T_PGM_HOLD % BYTE_W == 0))
  `CM_STATIC_ASSERT(s_byte_fields, (T_READ_W <= BYTE_W) && (LIMIT_W <= BYTE_W))
  `CM_STATIC_ASSERT(s_margin_lane, RAW_MARGIN == BYTE_W)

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

  // Wait states: one for a register, one to six for the image port
  `CM_ASSERT(a_pready_register, access && !image_port |=> pready_o, clk_i, rst_ni)
  `CM_ASSERT(a_pready_access, pready_o |-> psel_i && penable_i && $past(access), clk_i,
             rst_ni && rst_pin_ni)
  `CM_ASSERT(a_pslverr_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `CM_ASSERT(a_image_wait_bound, img_req_o && !$past(img_req_o) |-> ##[0:5] img_done_i, clk_i,
             rst_ni && rst_pin_ni)

  // Image port
  // The request ends with the master's transfer, so its hold is off with the
  // APB checks, as is the wait bound above.
  `CM_ASSERT_HANDSHAKE(a_image_request, img_req_o, img_done_i, {img_write_o, img_mem_o, img_value_o
                       }, clk_i, rst_ni && rst_pin_ni)
  `CM_ASSERT(a_image_done_request, img_done_i |-> img_req_o, clk_i, rst_ni)
  `CM_ASSERT(a_image_error_write, img_done_i && img_error_i |-> img_write_o, clk_i, rst_ni)
  `CM_ASSERT(a_image_present, img_req_o |-> MEM_PRESENT[img_mem_o], clk_i, rst_ni)

  // Commands
  `CM_ASSERT(
      a_start_idle,
      cmd_o.load_start || cmd_o.program_start || cmd_o.raw_start |-> status_i.seq == SEQ_IDLE,
      clk_i, rst_ni)
  `CM_ASSERT(a_one_start, $onehot0({cmd_o.load_start, cmd_o.program_start, cmd_o.raw_start}),
             clk_i, rst_ni)
  `CM_ASSERT(a_abort_not_with_program, !(cmd_o.program_start && cmd_o.abort_req), clk_i, rst_ni)

  // No write effect with PSLVERR
  `CM_ASSERT(a_error_no_write, access && access_error |-> !write_ok && (cmd_d == '0), clk_i, rst_ni)
  `CM_ASSERT(a_error_stable, pslverr_o |-> $stable(timing_o) && $stable(irq_enable_q) && $stable
                             (raw_addr_q) && $stable(staging_q) && (cmd_o == '0) && (($past(err_q)
                             & ~err_q) == '0) && (($past(irq_status_q) & ~irq_status_q) == '0),
             clk_i, rst_ni)
  `CM_ASSERT(a_timing_idle, !$stable(timing_o) |-> $past(!busy), clk_i, rst_ni)

  // Outputs known
  `CM_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_pslverr_known, pslverr_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_cmd_known, cmd_o, clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_image_request_known, img_req_o, clk_i, rst_ni)

  `CM_COVER(c_command_busy, busy_set, clk_i, rst_ni)
  `CM_COVER(c_image_write_refused, img_req_o && img_done_i && img_error_i, clk_i, rst_ni)
  `CM_COVER(c_image_wait, img_req_o && !img_done_i, clk_i, rst_ni)
  `CM_COVER(c_error_set_and_clear, (err_new & err_clear) != '0, clk_i, rst_ni)
  `CM_COVER(c_irq_set_and_clear, (irq_set & irq_clear) != '0, clk_i, rst_ni)
  `CM_COVER(c_records_saturate, records_sum[CNT_W], clk_i, rst_ni)

endmodule
