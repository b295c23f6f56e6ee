// =============================================================================
// cm_assert.svh : assertion macros used by every module
// =============================================================================

`ifndef CM_ASSERT_SVH
`define CM_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, sampled on the rising edge, off while in reset
`define CM_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) prop) \
    else $error("%m: assertion %s failed", `"name`");

// Signal never unknown out of reset
`define CM_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `CM_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid/ready source: payload and valid hold until accepted
`define CM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `CM_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// Coverage point
`define CM_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) prop);

// Elaboration-time check of a parameter
`define CM_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`else

`define CM_ASSERT(name, prop, clk, rst_n)
`define CM_ASSERT_KNOWN(name, sig, clk, rst_n)
`define CM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define CM_COVER(name, prop, clk, rst_n)
`define CM_STATIC_ASSERT(name, cond)

`endif

`endif
