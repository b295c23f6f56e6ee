// =============================================================================
// cm_gl_x_tb.sv : controller netlist leaving reset from unknown state
// =============================================================================

`timescale 1ns / 10ps

module cm_gl_x_tb;

  import cm_mbist_pkg::*;

  // ===========================================================================
  // Run lengths
  // ===========================================================================
  localparam realtime CLK_HALF = 7.8;  // 64 MHz

  // The internal reset asserts at the second rising edge that samples rst_ni
  // low. Before that edge every flop and the handshake gate are unknown, so
  // no output is checked there.
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 32;
  localparam int unsigned NUM_OUTPUTS = 12;

  // ===========================================================================
  // Controller ports
  // ===========================================================================
  logic                                     clk;
  logic                                     rst_n;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic         [               APB_AW-1:0] paddr;
  logic         [               APB_DW-1:0] pwdata;
  logic         [                      3:0] pstrb;
  logic         [                      2:0] pprot;
  logic         [               APB_DW-1:0] prdata;
  logic                                     pready;
  logic                                     pslverr;
  logic                                     irq;
  logic                                     start;
  logic                                     done;
  logic                                     go;
  logic         [ $bits(cm_tbus_sel_t)-1:0] tbus_sel_bits;
  logic         [ $bits(cm_tbus_req_t)-1:0] tbus_req_bits;
  logic         [               DATA_W-1:0] tbus_rdata;
  logic                                     exp_valid;
  logic                                     exp_ready;
  logic         [                      3:0] exp_data;
  logic                                     exp_first;
  logic                                     exp_last;
  logic                                     sig_valid;
  logic                                     sig_ready;
  logic         [$bits(cm_signature_t)-1:0] sig;
  logic                                     fuse_valid;
  logic                                     fuse_ready;
  logic         [             MEM_ID_W-1:0] fuse_mem;
  logic         [             REPAIR_W-1:0] fuse_repair;

  cm_tbus_sel_t                             tbus_sel;
  cm_tbus_req_t                             tbus_req;

  assign tbus_sel = tbus_sel_bits;
  assign tbus_req = tbus_req_bits;

  cm_mbist_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq),
      .start_i      (start),
      .done_o       (done),
      .go_o         (go),
      .tbus_sel_o   (tbus_sel_bits),
      .tbus_req_o   (tbus_req_bits),
      .tbus_rdata_i (tbus_rdata),
      .exp_valid_o  (exp_valid),
      .exp_ready_i  (exp_ready),
      .exp_data_o   (exp_data),
      .exp_first_o  (exp_first),
      .exp_last_o   (exp_last),
      .sig_valid_o  (sig_valid),
      .sig_ready_i  (sig_ready),
      .sig_o        (sig),
      .fuse_valid_i (fuse_valid),
      .fuse_ready_o (fuse_ready),
      .fuse_mem_i   (fuse_mem),
      .fuse_repair_i(fuse_repair)
  );

  // ===========================================================================
  // Clock and idle inputs
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    start       = 1'b0;
    tbus_rdata  = '0;
    exp_ready   = 1'b1;
    sig_ready   = 1'b1;
    fuse_valid  = 1'b0;
    fuse_mem    = '0;
    fuse_repair = '0;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned cycle;
  int unsigned fail_count[NUM_OUTPUTS];
  int unsigned samples;

  // An output fails when it is unknown, or when it must be held low by the
  // reset and is not
  task automatic check_output(input int unsigned index, input string name, input string value,
                              input bit unknown, input bit held_low, input bit is_low,
                              input string phase);
    if (unknown || (held_low && !is_low)) begin
      if (fail_count[index] == 0) begin
        $display("gl-x: FAIL %s is %s %s (cycle %0d)", name, value, phase, cycle);
      end
      fail_count[index]++;
    end
  endtask

  // Held low once the internal reset is active: PREADY, both valids and fuse
  // ready (specification section 10.1), the selection and request (interface
  // section 3.2), and done, go and the interrupt (STATUS and IRQ_STATUS reset
  // to zero). The others must be known from then on.
  task automatic sample (input bit in_reset, input bit synced);
    string phase;
    phase = in_reset ? "in reset" : "after reset";
    samples++;
    if (synced) begin
      check_output(3, "pready_o", $sformatf("%b", pready), $isunknown(pready), in_reset,
                   pready === 1'b0, phase);
      check_output(5, "exp_valid_o", $sformatf("%b", exp_valid), $isunknown(exp_valid), in_reset,
                   exp_valid === 1'b0, phase);
      check_output(8, "sig_valid_o", $sformatf("%b", sig_valid), $isunknown(sig_valid), in_reset,
                   sig_valid === 1'b0, phase);
      check_output(9, "fuse_ready_o", $sformatf("%b", fuse_ready), $isunknown(fuse_ready), in_reset,
                   fuse_ready === 1'b0, phase);
      check_output(0, "done_o", $sformatf("%b", done), $isunknown(done), in_reset, done === 1'b0,
                   phase);
      check_output(1, "go_o", $sformatf("%b", go), $isunknown(go), in_reset, go === 1'b0, phase);
      check_output(2, "irq_o", $sformatf("%b", irq), $isunknown(irq), in_reset, irq === 1'b0,
                   phase);
      check_output(4, "pslverr_o", $sformatf("%b", pslverr), $isunknown(pslverr), 1'b0, 1'b1,
                   phase);
      check_output(6, "exp_first_o", $sformatf("%b", exp_first), $isunknown(exp_first), 1'b0, 1'b1,
                   phase);
      check_output(7, "exp_last_o", $sformatf("%b", exp_last), $isunknown(exp_last), 1'b0, 1'b1,
                   phase);
      check_output(10, "tbus_sel_o", $sformatf("%b", tbus_sel), $isunknown(tbus_sel), in_reset,
                   tbus_sel === '0, phase);
      check_output(11, "tbus_req_o.cmd", $sformatf("%b", tbus_req.cmd), $isunknown(tbus_req.cmd),
                   in_reset, tbus_req.cmd === CMD_IDLE, phase);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int unsigned failing;
    cycle   = 0;
    samples = 0;
    foreach (fail_count[i]) fail_count[i] = 0;

    // Reset with the clock running; outputs sampled mid-cycle
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      sample (1'b1, cycle > SYNC_CYCLES);
    end

    // Release, then every cycle after it
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle++;
      sample (1'b0, 1'b1);
    end

    failing = 0;
    foreach (fail_count[i]) failing += (fail_count[i] != 0);
    if (failing != 0) begin
      $fatal(1, "gl-x: %0d of %0d control outputs failed", failing, NUM_OUTPUTS);
    end
    $display("gl-x: PASS, %0d control outputs known and reset values held, %0d samples",
             NUM_OUTPUTS, samples);
    $finish;
  end

endmodule
