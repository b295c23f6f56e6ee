// =============================================================================
// cm_lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Shared constants and helpers; every build uses a different subset of them
lint_off -rule UNUSEDPARAM -file "*/cm_mbist_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cm_mbist_pkg.sv"

// The register file's last written data serves only the CAM's syndrome merge,
// so the other register file instances leave that output open
lint_off -rule PINCONNECTEMPTY -file "*/cm_mbist_cam.sv" -match "*'wdata_q_o'*"
lint_off -rule PINCONNECTEMPTY -file "*/cm_mbist_bira.sv" -match "*'wdata_q_o'*"

// Repair and fuse constants and table helpers, of which each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*/cm_fuse_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cm_fuse_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cm_repair_pkg.sv"
