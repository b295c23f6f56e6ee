# =============================================================================
# elab.ys : elaboration checks of every shipped build
# =============================================================================

# Controller
read_slang -D SYNTHESIS -F rtl/cm_mbist_top.f --top cm_mbist_top
hierarchy -check -top cm_mbist_top
proc
opt_clean
check -assert

# Latches only in the clock gates and the register files
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u a:src=*cm_clk_gate.sv* %d a:src=*cm_rf_1r1w.sv* %d
select -assert-any t:$dlatch a:src=*cm_rf_1r1w.sv* %i
design -reset

# Collar
read_slang -D SYNTHESIS -F rtl/cm_mbist_collar.f --top cm_mbist_collar
hierarchy -check -top cm_mbist_collar
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u
design -reset

# Bus stage
read_slang -D SYNTHESIS -F rtl/cm_mbist_tbus_stage.f --top cm_mbist_tbus_stage
hierarchy -check -top cm_mbist_tbus_stage
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u
design -reset

# Repair-fuse controller
read_slang -D SYNTHESIS -F rtl/cm_fuse_top.f --top cm_fuse_top
hierarchy -check -top cm_fuse_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u a:src=*cm_clk_gate.sv* %d a:src=*cm_rf_1r1w.sv* %d
select -assert-any t:$dlatch a:src=*cm_rf_1r1w.sv* %i
