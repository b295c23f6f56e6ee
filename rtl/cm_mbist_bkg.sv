// =============================================================================
// cm_mbist_bkg.sv : data background generator
// =============================================================================

`include "cm_assert.svh"

module cm_mbist_bkg
  import cm_mbist_pkg::*;
(
    input  logic [ BKG_W-1:0] bkg_i,
    input  logic              pol_i,
    output logic [DATA_W-1:0] data_o
);

  localparam int unsigned INDEX_W = $clog2(DATA_W);
  localparam int unsigned LOW_W = INDEX_W / 2;
  localparam int unsigned HIGH_W = INDEX_W - LOW_W;
  localparam int unsigned LOW_N = 1 << LOW_W;
  localparam int unsigned HIGH_N = 1 << HIGH_W;

  // ===========================================================================
  // Index bit select
  // ===========================================================================
  // Background k copies bit k-1 of the IO index, background 0 none
  logic [INDEX_W-1:0] index_sel;

  for (genvar k = 0; k < INDEX_W; k++) begin : g_sel
    localparam logic [BKG_W-1:0] CODE = BKG_W'(k + 1);
    assign index_sel[k] = bkg_i == CODE;
  end

  // ===========================================================================
  // Pattern
  // ===========================================================================
  // At most one index bit is selected, which keeps the low and high terms
  // exclusive and lets an XOR join them. The polarity rides on the low term.
  logic [ LOW_N-1:0] low_term;
  logic [HIGH_N-1:0] high_term;

  for (genvar l = 0; l < LOW_N; l++) begin : g_low
    localparam logic [LOW_W-1:0] INDEX = LOW_W'(l);
    assign low_term[l] = pol_i ^ (|(index_sel[LOW_W-1:0] & INDEX));
  end

  for (genvar h = 0; h < HIGH_N; h++) begin : g_high
    localparam logic [HIGH_W-1:0] INDEX = HIGH_W'(h);
    assign high_term[h] = |(index_sel[INDEX_W-1:LOW_W] & INDEX);
  end

  for (genvar i = 0; i < DATA_W; i++) begin : g_bit
    assign data_o[i] = low_term[i%LOW_N] ^ high_term[i/LOW_N];
  end

  // ===========================================================================
  // Static checks
  // ===========================================================================
  `CM_STATIC_ASSERT(s_width_power_of_two, DATA_W == (1 << INDEX_W))
  `CM_STATIC_ASSERT(s_backgrounds_fit, MAX_BKG <= INDEX_W + 1)
  `CM_STATIC_ASSERT(s_bkg_code_fits, MAX_BKG <= (1 << BKG_W))

endmodule
