// =============================================================================
// cm_mbist_rep.sv : collar repair value and repair signature
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_rep
  import cm_mbist_pkg::*;
(
    input logic                       clk_i,
    // Assertions sample the reset in disable iff, the flops use it asynchronously
    // verilator lint_off SYNCASYNCNET
    input logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                       start_i,
    input logic        [MEM_ID_W-1:0] mem_id_i,
    input cm_mem_cfg_t                mem_cfg_i,

    // Allocation to repair value
    input  cm_bira_result_t result_i,
    output cm_repair_t      repair_o,

    // Signature port
    input  logic          offer_i,
    input  cm_result_e    status_i,
    output logic          sig_valid_o,
    input  logic          sig_ready_i,
    output cm_signature_t sig_o,
    output logic          offer_done_o,
    input  logic          abort_i,

    // Register port readback
    output cm_signature_t       last_sig_o,
    output logic          [3:0] spare_health_o
);

  // ===========================================================================
  // Repair value
  // ===========================================================================
  // The macro moves IO i to column i + [en0 and i >= pos0] + [en1 and i >= pos1],
  // so a shift at p skips column p and the IOs above it climb by one. Two
  // shifts at a <= b skip columns a and b + 1. The analyzer names IOs by their
  // unshifted column and the spare column it used, and the rule below turns
  // that into shifts:
  //   spare column 0 alone, IO a : shift 0 at a; IO W-1 lands on column W
  //   spare column 1 alone, IO a : shifts at a and W-1; column W is skipped and
  //                                IO W-1 lands on column W+1
  //   both, IOs a < b            : shifts at a and b-1; IOs W-2, W-1 land on
  //                                columns W and W+1
  // A single repair uses spare column 1 only when the analyzer chose it,
  // that is when spare column 0 is bad or every order with it failed.
  logic [IO_W-1:0] top_io;
  logic [IO_W-1:0] io_low;
  logic [IO_W-1:0] io_high;

  assign top_io  = IO_W'(mem_cfg_i.width - 1'b1);
  assign io_low  = (result_i.io[0] < result_i.io[1]) ? result_i.io[0] : result_i.io[1];
  assign io_high = (result_i.io[0] < result_i.io[1]) ? result_i.io[1] : result_i.io[0];

  always_comb begin
    repair_o = '0;
    if (result_i.repairable) begin
      repair_o.row_en = result_i.row_used;
      for (int unsigned k = 0; k < 2; k++) begin
        repair_o.row[k] = result_i.row_used[k] ? result_i.row[k] : '0;
      end
      case (result_i.io_used)
        2'b01: begin
          repair_o.io_en     = 2'b01;
          repair_o.io_pos[0] = result_i.io[0];
        end
        2'b10: begin
          repair_o.io_en     = 2'b11;
          repair_o.io_pos[0] = result_i.io[1];
          repair_o.io_pos[1] = top_io;
        end
        2'b11: begin
          repair_o.io_en     = 2'b11;
          repair_o.io_pos[0] = io_low;
          repair_o.io_pos[1] = io_high - 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Signature
  // ===========================================================================
  logic                sig_valid_q;
  cm_signature_t       sig_q;
  logic          [3:0] health_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_valid_q <= 1'b0;
      sig_q       <= '0;
    end else begin
      if (offer_i) begin
        sig_valid_q  <= 1'b1;
        sig_q.mem_id <= mem_id_i;
        sig_q.status <= status_i;
        sig_q.repair <= repair_o;
      end else if (abort_i || sig_ready_i) begin
        sig_valid_q <= 1'b0;
      end
    end
  end

  // Spare health is cleared at start and taken when an analysis result
  // appears. The analyzer holds its last result until the next memory starts,
  // that is past the start of a new run, so only the first cycle counts.
  logic result_present;
  logic result_present_q;

  assign result_present = result_i.repairable || result_i.needs_repair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_present_q <= 1'b0;
      health_q         <= '0;
    end else begin
      result_present_q <= result_present;
      if (start_i) begin
        health_q <= '0;
      end else if (result_present && !result_present_q) begin
        health_q <= result_i.bad_spares;
      end
    end
  end

  assign sig_valid_o    = sig_valid_q;
  assign sig_o          = sig_q;
  assign offer_done_o   = sig_valid_q && sig_ready_i;
  assign last_sig_o     = sig_q;
  assign spare_health_o = health_q;

  // Unused configuration fields
  (* unused *)
  logic unused_cfg;
  assign unused_cfg = ^{mem_cfg_i.present, mem_cfg_i.addr_bits, mem_cfg_i.col_bits,
                        mem_cfg_i.latency, mem_cfg_i.stages, mem_cfg_i.row_swap,
                        mem_cfg_i.row_xor, mem_cfg_i.col_xor};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Abort counts as the end of an offer, since it withdraws valid at once
  `CM_ASSERT_HANDSHAKE(a_sig, sig_valid_o, sig_ready_i || abort_i, sig_o, clk_i, rst_ni)
  `CM_ASSERT(a_offer_when_free, offer_i |-> !sig_valid_q, clk_i, rst_ni)
  `CM_ASSERT(a_offer_status, offer_i |-> (status_i == RES_REPAIRED) || (status_i == RES_FAIL),
             clk_i, rst_ni)
  `CM_ASSERT(a_no_take_after_abort, abort_i |=> !sig_valid_o, clk_i, rst_ni)
  `CM_ASSERT(a_distinct_ios, (result_i.io_used == 2'b11) |-> (result_i.io[0] != result_i.io[1]),
             clk_i, rst_ni)
  `CM_ASSERT_KNOWN(a_sig_valid_known, sig_valid_o, clk_i, rst_ni)
  `CM_COVER(c_abort_withdraws, sig_valid_o && !sig_ready_i && abort_i, clk_i, rst_ni)
  `CM_COVER(c_spare_column_one_alone, result_i.repairable && (result_i.io_used == 2'b10), clk_i,
            rst_ni)

endmodule
