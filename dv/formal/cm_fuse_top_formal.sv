// =============================================================================
// cm_fuse_top_formal.sv : formal top of the fuse controller
// =============================================================================

module cm_fuse_top_formal
  import cm_repair_pkg::*;
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS   = 64,
    parameter  int unsigned T_READ_RESET = 1,
    // Load environment: always-ready receiver, no capture, no distribution
    // request and no register write but LOAD
    parameter  bit          LOAD_ONLY    = 1'b0,
    parameter  int unsigned LOAD_BOUND   = `CM_FUSE_LOAD_BOUND,
    localparam int unsigned BIT_AW       = unsigned'($clog2(ARRAY_BITS))
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic           [  APB_AW-1:0] paddr_i,
    input  logic           [  APB_DW-1:0] pwdata_i,
    input  logic           [         3:0] pstrb_i,
    input  logic           [         2:0] pprot_i,
    output logic           [  APB_DW-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o,
    input  logic                          sig_valid_i,
    output logic                          sig_ready_o,
    input  logic           [MEM_ID_W-1:0] sig_mem_i,
    input  cm_sig_status_e                sig_status_i,
    input  cm_repair_t                    sig_repair_i,
    output logic                          rep_valid_o,
    input  logic                          rep_ready_i,
    output logic           [MEM_ID_W-1:0] rep_mem_o,
    output cm_repair_t                    rep_repair_o,
    output logic                          load_done_o,
    output logic                          load_ok_o,
    input  logic                          dist_req_i,
    output logic           [  BIT_AW-1:0] fuse_addr_o,
    output logic                          fuse_read_o,
    output logic                          fuse_margin_o,
    output logic                          fuse_pgm_en_o,
    output logic                          fuse_pulse_o,
    input  logic           [  WORD_W-1:0] fuse_rdata_i,
    input  logic                          fuse_supply_ok_i
);

  // ===========================================================================
  // Start in reset
  // ===========================================================================
  // The reset synchronizer's flops have no reset. They start in reset, and
  // the pin is held low until both have taken it.
  logic [1:0] age_q = 2'd0;

  always_ff @(posedge clk_i) begin
    age_q <= age_q + 2'(age_q != 2'd3);
  end

  m_start_in_reset :
  assume property (@(posedge clk_i) age_q == 2'd3 || !rst_ni);

  m_start_synchronized :
  assume property (@(posedge clk_i) age_q != 2'd0 || !u_top.u_mac.rst_ni);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Everything else is free in every cycle, the macro's read data included,
  // except in the load environment
  logic              rst_n;
  logic              psel;
  logic              sig_valid;
  logic              rep_ready;
  logic              dist_req;
  logic [WORD_W-1:0] fuse_rdata;

  if (LOAD_ONLY) begin : g_load_only
    // The power-up load with an always-ready receiver, no capture, no
    // distribution request and no register access. The pin and these inputs
    // are tied rather than assumed, so that the unrolled model keeps the
    // cycle count since the release as a constant of each step.
    assign rst_n      = age_q == 2'd3;
    assign psel       = 1'b0;
    assign sig_valid  = 1'b0;
    assign rep_ready  = 1'b1;
    assign dist_req   = 1'b0;

    // Any fuse contents, fixed for the run, drive the word of the last
    // strobe in place of the read data pin. The fuses are a flop without
    // reset that keeps its free initial value.
    logic [ARRAY_BITS-1:0] fuses;
    logic [    BIT_AW-1:0] read_addr_q;

    always_ff @(posedge clk_i) begin
      fuses <= fuses;
      if (fuse_read_o) begin
        read_addr_q <= fuse_addr_o;
      end
    end

    assign fuse_rdata = fuses[{read_addr_q[BIT_AW-1:WORD_BIT_W], 3'b000}+:WORD_W];

    // Load time, counted from the internal reset's release like the
    // checker's own count, which restarts at every LOAD
    logic [15:0] since_q = '0;
    logic        done_seen_q = 1'b0;

    always_ff @(posedge clk_i) begin
      if (!u_top.u_mac.rst_ni) begin
        since_q     <= '0;
        done_seen_q <= 1'b0;
      end else begin
        since_q     <= since_q + 16'(since_q != '1);
        done_seen_q <= done_seen_q || load_done_o;
      end
    end

    a_load_bound :
    assert property (@(posedge clk_i)
      !u_top.u_mac.rst_ni || since_q < 16'(LOAD_BOUND) || load_done_o || done_seen_q);
  end else begin : g_free
    assign rst_n      = rst_ni;
    assign psel       = psel_i;
    assign sig_valid  = sig_valid_i;
    assign rep_ready  = rep_ready_i;
    assign dist_req   = dist_req_i;
    assign fuse_rdata = fuse_rdata_i;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  cm_fuse_top #(
      .ARRAY_BITS       (ARRAY_BITS),
      .T_READ_RESET     (T_READ_RESET),
      .T_PULSE_RESET    (2),
      .T_SETUP_RESET    (2),
      .T_HOLD_RESET     (2),
      .PULSE_LIMIT_RESET(2)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .psel_i          (psel),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .sig_valid_i     (sig_valid),
      .sig_ready_o     (sig_ready_o),
      .sig_mem_i       (sig_mem_i),
      .sig_status_i    (sig_status_i),
      .sig_repair_i    (sig_repair_i),
      .rep_valid_o     (rep_valid_o),
      .rep_ready_i     (rep_ready),
      .rep_mem_o       (rep_mem_o),
      .rep_repair_o    (rep_repair_o),
      .load_done_o     (load_done_o),
      .load_ok_o       (load_ok_o),
      .dist_req_i      (dist_req),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_read_o     (fuse_read_o),
      .fuse_margin_o   (fuse_margin_o),
      .fuse_pgm_en_o   (fuse_pgm_en_o),
      .fuse_pulse_o    (fuse_pulse_o),
      .fuse_rdata_i    (fuse_rdata),
      .fuse_supply_ok_i(fuse_supply_ok_i)
  );

  // ===========================================================================
  // Reach
  // ===========================================================================
  c_pulse :
  cover property (@(posedge clk_i) fuse_pulse_o);

  c_load_done :
  cover property (@(posedge clk_i) load_done_o);

endmodule
