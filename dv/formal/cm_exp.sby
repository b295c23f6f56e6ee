# =============================================================================
# cm_exp.sby : exporter framing and bounded progress proofs
# =============================================================================

# Framing is proved at the full width. The progress bounds are proved for
# memories up to 128 bits wide (16 symbols) in make formal, at the full width
# in make formal-wide, and shown tight up to 32 bits.

[tasks]
framing
progress
progress_full
reach

[options]
framing: mode prove
progress: mode prove
progress_full: mode prove
reach: mode cover
reach: depth 36
~progress_full: timeout 3600
progress_full: timeout 10800

[engines]
framing: abc pdr
progress: abc pdr
progress_full: abc pdr
reach: smtbmc bitwuzla

[script]
framing: read_slang -D FORMAL --no-implicit-memories --top cm_exp_formal cm_repair_pkg.sv cm_mbist_pkg.sv cm_mbist_hsc.sv cm_mbist_exp.sv cm_exp_props.sv cm_exp_bind.sv cm_exp_formal.sv
progress: read_slang -D FORMAL --no-implicit-memories --top cm_exp_formal -G WIDTH_MAX=128 cm_repair_pkg.sv cm_mbist_pkg.sv cm_mbist_hsc.sv cm_mbist_exp.sv cm_exp_props.sv cm_exp_bind.sv cm_exp_formal.sv
progress_full: read_slang -D FORMAL --no-implicit-memories --top cm_exp_formal cm_repair_pkg.sv cm_mbist_pkg.sv cm_mbist_hsc.sv cm_mbist_exp.sv cm_exp_props.sv cm_exp_bind.sv cm_exp_formal.sv
reach: read_slang -D FORMAL --no-implicit-memories --top cm_exp_formal -G WIDTH_MAX=32 cm_repair_pkg.sv cm_mbist_pkg.sv cm_mbist_hsc.sv cm_mbist_exp.sv cm_exp_props.sv cm_exp_bind.sv cm_exp_formal.sv
prep -top cm_exp_formal
select -assert-none t:$dlatch t:$adlatch %u
select -assert-none t:$*dff* t:$*dff* w:clk_i %co1:+[CLK] %i %d
framing: chformal -assert -remove c:*.a_rec_progress c:*.a_end_progress
reach: chformal -assert -remove
opt_clean

[files]
../../rtl/cm_assert.svh
../../rtl/cm_repair_pkg.sv
../../rtl/cm_mbist_pkg.sv
../../rtl/cm_mbist_hsc.sv
../../rtl/cm_mbist_exp.sv
cm_exp_props.sv
cm_exp_bind.sv
cm_exp_formal.sv
