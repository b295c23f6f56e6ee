# =============================================================================
# cm_fuse_mac.sby : macro sequencer pulse safety proofs
# =============================================================================

# The sequencer runs alone with a 64-bit array and every input free, timing
# included. Its own caller rules become assumptions; every other assertion of
# the sequencer is proved together with the port checker.

[tasks]
safety
reach

[options]
safety: mode prove
safety: depth 3
reach: mode cover
reach: depth 24
timeout 900

[engines]
safety: smtbmc yices
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top cm_fuse_mac_formal cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_mac.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_mac_formal.sv
prep -top cm_fuse_mac_formal
select -assert-none t:$dlatch t:$adlatch %u
select -assert-none t:$*dff* t:$*dff* w:clk_i %co1:+[CLK] %i %d

chformal -assert -assert2assume c:*.a_req_stable c:*.a_op_known c:*.a_program_enabled
chformal -assert -remove c:*.a_mask_in_window
reach: chformal -assert -remove
opt_clean

[files]
../../rtl/cm_assert.svh
../../rtl/cm_repair_pkg.sv
../../rtl/cm_fuse_pkg.sv
../../rtl/cm_fuse_mac.sv
cm_fuse_mac_props.sv
cm_fuse_mac_bind.sv
cm_fuse_mac_formal.sv
