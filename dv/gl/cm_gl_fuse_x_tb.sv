// =============================================================================
// cm_gl_fuse_x_tb.sv : fuse controller netlist leaving reset from unknown state
// =============================================================================

`timescale 1ns / 10ps

module cm_gl_fuse_x_tb;

  import cm_repair_pkg::*;

  // Icarus does not elaborate the fuse package's functions, so its port
  // widths are repeated here
  localparam int unsigned MEM_ID_W = 5;
  localparam int unsigned FUSE_BITS = 2048;
  localparam int unsigned WORD_W = 8;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;

  // ===========================================================================
  // Run lengths
  // ===========================================================================
  localparam realtime CLK_HALF = 7.8;  // 64 MHz

  // The internal reset asserts at the second rising edge that samples rst_ni
  // low. Before that edge the flops hold their unknown power-up state, so only
  // the macro outputs, which rst_ni gates itself, are checked there.
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned NUM_OUTPUTS = 12;
  localparam int unsigned BIT_AW = $clog2(FUSE_BITS);

  // The power-up load of a blank array reads its first header and ends well
  // inside the load budget of the reference model
  localparam int unsigned LOAD_BUDGET = 6400;
  localparam int unsigned CHECK_CYCLES = 512;

  // ===========================================================================
  // Controller ports
  // ===========================================================================
  logic                clk;
  logic                rst_n;
  logic                test_en;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [  APB_AW-1:0] paddr;
  logic [  APB_DW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic [  APB_DW-1:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
  logic                sig_valid;
  logic                sig_ready;
  logic [MEM_ID_W-1:0] sig_mem;
  logic [         1:0] sig_status;
  logic [REPAIR_W-1:0] sig_repair;
  logic                rep_valid;
  logic                rep_ready;
  logic [MEM_ID_W-1:0] rep_mem;
  logic [REPAIR_W-1:0] rep_repair;
  logic                load_done;
  logic                load_ok;
  logic                dist_req;
  logic [  BIT_AW-1:0] fuse_addr;
  logic                fuse_read;
  logic                fuse_margin;
  logic                fuse_pgm_en;
  logic                fuse_pulse;
  logic [  WORD_W-1:0] fuse_rdata;
  logic                fuse_supply_ok;

  cm_fuse_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (test_en),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .sig_valid_i     (sig_valid),
      .sig_ready_o     (sig_ready),
      .sig_mem_i       (sig_mem),
      .sig_status_i    (sig_status),
      .sig_repair_i    (sig_repair),
      .rep_valid_o     (rep_valid),
      .rep_ready_i     (rep_ready),
      .rep_mem_o       (rep_mem),
      .rep_repair_o    (rep_repair),
      .load_done_o     (load_done),
      .load_ok_o       (load_ok),
      .dist_req_i      (dist_req),
      .fuse_addr_o     (fuse_addr),
      .fuse_read_o     (fuse_read),
      .fuse_margin_o   (fuse_margin),
      .fuse_pgm_en_o   (fuse_pgm_en),
      .fuse_pulse_o    (fuse_pulse),
      .fuse_rdata_i    (fuse_rdata),
      .fuse_supply_ok_i(fuse_supply_ok)
  );

  // ===========================================================================
  // Clock, idle inputs and a blank fuse array
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    rst_n          = 1'b0;
    test_en        = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    sig_valid      = 1'b0;
    sig_mem        = '0;
    sig_status     = '0;
    sig_repair     = '0;
    rep_ready      = 1'b1;
    dist_req       = 1'b0;
    fuse_rdata     = '0;
    fuse_supply_ok = 1'b0;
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
        $display("gl-x-fuse: FAIL %s is %s %s (cycle %0d)", name, value, phase, cycle);
      end
      fail_count[index]++;
    end
  endtask

  // Held low while rst_ni is low: the macro strobes (interface section 2.1).
  // Held low once the internal reset is active: the handshakes, load status
  // and interrupt, and the margin select, the bit address and PSLVERR, which
  // are flops of that reset.
  task automatic sample (input bit in_reset, input bit synced);
    string phase;
    phase = in_reset ? "in reset" : "after reset";
    samples++;
    check_output(0, "fuse_read_o", $sformatf("%b", fuse_read), $isunknown(fuse_read), in_reset,
                 fuse_read === 1'b0, phase);
    check_output(1, "fuse_pgm_en_o", $sformatf("%b", fuse_pgm_en), $isunknown(fuse_pgm_en),
                 in_reset, fuse_pgm_en === 1'b0, phase);
    check_output(2, "fuse_pulse_o", $sformatf("%b", fuse_pulse), $isunknown(fuse_pulse), in_reset,
                 fuse_pulse === 1'b0, phase);
    if (synced) begin
      check_output(3, "rep_valid_o", $sformatf("%b", rep_valid), $isunknown(rep_valid), in_reset,
                   rep_valid === 1'b0, phase);
      check_output(4, "sig_ready_o", $sformatf("%b", sig_ready), $isunknown(sig_ready), in_reset,
                   sig_ready === 1'b0, phase);
      check_output(5, "pready_o", $sformatf("%b", pready), $isunknown(pready), in_reset,
                   pready === 1'b0, phase);
      check_output(6, "irq_o", $sformatf("%b", irq), $isunknown(irq), in_reset, irq === 1'b0,
                   phase);
      check_output(7, "load_done_o", $sformatf("%b", load_done), $isunknown(load_done), in_reset,
                   load_done === 1'b0, phase);
      check_output(8, "load_ok_o", $sformatf("%b", load_ok), $isunknown(load_ok), in_reset,
                   load_ok === 1'b0, phase);
      check_output(9, "fuse_margin_o", $sformatf("%b", fuse_margin), $isunknown(fuse_margin),
                   in_reset, fuse_margin === 1'b0, phase);
      check_output(10, "fuse_addr_o", $sformatf("%b", fuse_addr), $isunknown(fuse_addr), in_reset,
                   fuse_addr === '0, phase);
      check_output(11, "pslverr_o", $sformatf("%b", pslverr), $isunknown(pslverr), in_reset,
                   pslverr === 1'b0, phase);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int unsigned failing;
    int unsigned reads;
    int unsigned load_cycles;
    cycle       = 0;
    samples     = 0;
    reads       = 0;
    load_cycles = 0;
    foreach (fail_count[i]) fail_count[i] = 0;

    // Reset with the clock running; outputs sampled mid-cycle
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      sample (1'b1, cycle > SYNC_CYCLES);
    end

    // Release, then every cycle until the power-up load of the blank array
    // has ended and some time after it
    rst_n = 1'b1;
    while (load_cycles < LOAD_BUDGET && !(load_done === 1'b1)) begin
      @(negedge clk);
      cycle++;
      load_cycles++;
      reads += (fuse_read === 1'b1);
      sample (1'b0, 1'b1);
    end
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle++;
      sample (1'b0, 1'b1);
    end

    failing = 0;
    foreach (fail_count[i]) failing += (fail_count[i] != 0);
    if (reads == 0) begin
      $display("gl-x-fuse: FAIL the power-up load read no fuse word");
      failing++;
    end
    if (load_done !== 1'b1) begin
      $display("gl-x-fuse: FAIL load_done_o is %b %0d cycles after the release", load_done,
               load_cycles);
      failing++;
    end
    if (failing != 0) begin
      $fatal(1, "gl-x-fuse: %0d checks failed", failing);
    end
    $display("gl-x-fuse: PASS, %0d outputs known and held, load done in %0d cycles, %0d samples",
             NUM_OUTPUTS, load_cycles, samples);
    $finish;
  end

endmodule
