// =============================================================================
// cm_lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Shared constants and helpers; every build uses a different subset of them
lint_off -rule UNUSEDPARAM -file "*/cm_mbist_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cm_mbist_pkg.sv"
