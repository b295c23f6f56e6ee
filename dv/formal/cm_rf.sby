# =============================================================================
# cm_rf.sby : latch register file against its flop twin
# =============================================================================

# Four entries of 8 bits, 40 steps of the global clock (20 clock cycles)

[tasks]
equiv

[options]
equiv: mode bmc
equiv: depth 40
equiv: multiclock on
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top cm_rf_1r1w -G DEPTH=4 -G WIDTH=8 cm_rf_1r1w_twin.sv
rename cm_rf_1r1w cm_rf_1r1w_twin
read_slang -D FORMAL --top cm_rf_1r1w -G DEPTH=4 -G WIDTH=8 cm_clk_gate.sv cm_rf_1r1w.sv
read_verilog -formal -sv cm_rf_formal.sv
prep -top cm_rf_formal
select -assert-any t:$dlatch a:src=*cm_rf_1r1w.sv* %i

[files]
../../rtl/cm_assert.svh
../../rtl/cm_clk_gate.sv
../../rtl/cm_rf_1r1w.sv
cm_rf_1r1w_twin.sv
cm_rf_formal.sv
