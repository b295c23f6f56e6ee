// =============================================================================
// cm_cov_hook.sv : coverage dump when a bench model ends
// =============================================================================

// The benches build one model and one context per test and never write the
// coverage counters themselves. This module is bound into the bench top, so
// that the final block of each model writes its own data file before the
// model is deleted.
module cm_cov_hook;

  import "DPI-C" context function void cm_cov_dump();

  final cm_cov_dump();

endmodule

`ifdef CM_COV_BIND
bind `CM_COV_BIND cm_cov_hook u_cov_hook ();
`endif
