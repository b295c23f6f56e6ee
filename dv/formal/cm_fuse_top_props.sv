// =============================================================================
// cm_fuse_top_props.sv : fuse controller program range and load time checker
// =============================================================================

// Every property is one expression over registered state, so that Yosys takes
// it. Beside the top level's ports the checker reads the ports of the macro
// sequencer (reset, window) and of the controller (status, events).
module cm_fuse_top_props
  import cm_fuse_pkg::*;
#(
    parameter  int unsigned ARRAY_BITS    = FUSE_BITS,
    // Load bound, held while T_READ is at most LOAD_READ_MAX
    parameter  int unsigned LOAD_BOUND    = 6400,
    parameter  int unsigned LOAD_READ_MAX = 4,
    localparam int unsigned BIT_AW        = unsigned'($clog2(ARRAY_BITS))
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rst_int_ni,
    // Register port and streams
    input logic                         psel_i,
    input logic                         pwrite_i,
    input logic            [APB_AW-1:0] paddr_i,
    input logic            [APB_DW-1:0] pwdata_i,
    input logic                         sig_valid_i,
    input logic                         rep_ready_i,
    input logic                         dist_req_i,
    input logic                         load_done_i,
    // Fuse macro
    input logic            [BIT_AW-1:0] fuse_addr_i,
    input logic                         fuse_read_i,
    input logic                         fuse_pgm_en_i,
    input logic                         fuse_pulse_i,
    // Sequencer and controller ports
    input logic            [  BIT_AW:0] window_lo_i,
    input logic            [  BIT_AW:0] window_hi_i,
    input cm_fuse_timing_t              timing_i,
    input cm_fuse_status_t              status_i,
    input cm_fuse_event_t               event_i
);

  localparam int unsigned WAIT_W = 16;
  localparam logic [APB_AW-1:0] CMD_OFFSET = 12'h004;
  localparam logic [APB_DW-1:0] CMD_LOAD = 32'h0000_0001;

  // ===========================================================================
  // Program range
  // ===========================================================================
  // The append pointer while no program sequence runs is the start of the
  // range that the next sequence may program
  logic [BIT_AW:0] start_q;
  logic [BIT_AW:0] append;
  logic            program_on;

  assign append     = status_i.append_ptr[BIT_AW:0];
  assign program_on = status_i.seq == SEQ_PROGRAM;

  always_ff @(posedge clk_i or negedge rst_int_ni) begin
    if (!rst_int_ni) begin
      start_q <= '0;
    end else if (!program_on) begin
      start_q <= append;
    end
  end

  logic [BIT_AW:0] pulse_bit;
  logic            pulse_inside;

  assign pulse_bit = {1'b0, fuse_addr_i};
  assign pulse_inside = pulse_bit >= window_lo_i && pulse_bit < window_hi_i
                     && window_lo_i >= start_q && window_hi_i <= (BIT_AW + 1)'(ARRAY_BITS);

  a_top_pulse_in_program :
  assert property (@(posedge clk_i) disable iff (!rst_int_ni) !fuse_pulse_i || program_on)
  else $error("%m: a_top_pulse_in_program failed");

  a_top_pulse_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_int_ni) !fuse_pulse_i || pulse_inside)
  else $error("%m: a_top_pulse_in_range failed");

  // Quiet while the pin or the internal reset is low; checked in reset
  a_top_quiet_in_reset :
  assert property (@(posedge clk_i)
    (rst_ni && rst_int_ni) || !(fuse_pulse_i || fuse_pgm_en_i || fuse_read_i))
  else $error("%m: a_top_quiet_in_reset failed");

  // ===========================================================================
  // Load time
  // ===========================================================================
  // From the internal reset's release, or from the start of a LOAD, until
  // load_done_o. The bound applies while the receiver is always ready and no
  // capture, distribution request or register write other than LOAD comes,
  // and the read strobe is no longer than the one the bound was derived for.
  logic              loading_q;
  logic              first_q;
  logic              quiet_q;
  logic [WAIT_W-1:0] wait_q;
  logic              load_write;
  logic              quiet;
  logic              restart;

  assign load_write = paddr_i == CMD_OFFSET && pwdata_i == CMD_LOAD;
  assign quiet      = rep_ready_i && !sig_valid_i && !dist_req_i
                   && !(psel_i && pwrite_i && !load_write)
                   && timing_i.read <= T_READ_W'(LOAD_READ_MAX);
  assign restart = event_i.load_start && !first_q;

  always_ff @(posedge clk_i or negedge rst_int_ni) begin
    if (!rst_int_ni) begin
      loading_q <= 1'b1;
      first_q   <= 1'b1;
      quiet_q   <= 1'b1;
      wait_q    <= '0;
    end else begin
      if (event_i.load_start) begin
        first_q <= 1'b0;
      end
      if (restart) begin
        loading_q <= 1'b1;
        quiet_q   <= quiet;
        wait_q    <= '0;
      end else if (loading_q) begin
        loading_q <= !load_done_i;
        quiet_q   <= quiet_q && quiet;
        wait_q    <= wait_q + WAIT_W'(wait_q != '1);
      end
    end
  end

  a_top_load_time :
  assert property (@(posedge clk_i) disable iff (!rst_int_ni)
    !(loading_q && quiet_q) || load_done_i || wait_q < WAIT_W'(LOAD_BOUND))
  else $error("%m: a_top_load_time failed");

endmodule
