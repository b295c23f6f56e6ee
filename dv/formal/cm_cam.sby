# =============================================================================
# cm_cam.sby : syndrome CAM queue, order and record proofs
# =============================================================================

# The queue proof cuts the keys free, because the queue does not depend on
# which entry a read hits. Each later proof assumes the properties the
# earlier ones proved. The register files are read as their flop twin,
# which cm_rf.sby shows to agree with the latch version.

[tasks]
queue
order
records
reach

[options]
queue: mode prove
queue: depth 2
order: mode prove
order: depth 2
records: mode prove
records: depth 2
reach: mode cover
reach: depth 24
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --no-implicit-memories --top cm_cam_formal cm_repair_pkg.sv cm_mbist_pkg.sv cm_clk_gate.sv cm_rf_1r1w_twin.sv cm_mbist_cam.sv cm_cam_props.sv cm_cam_bind.sv cm_cam_formal.sv
prep -top cm_cam_formal

# Clock gates become flop enables, so one clock serves the proof; the gate's
# AND is mapped to a gate first, the form that formalff recognizes. A gate
# that is not converted leaves a latch or a flop on a gated clock, and fails
# the run.
simplemap t:$logic_and a:src=*cm_clk_gate.sv* %i
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch %u
select -assert-none t:$*dff* t:$*dff* w:clk_i %co1:+[CLK] %i %d

# Property groups
select -set queue c:*.a_used_bound c:*.a_open_bound c:*.a_open_limit c:*.a_used_flags c:*.a_open_flags c:*.a_open_in_use c:*.a_quiet_empty c:*.a_credit_room c:*.a_credit_rule c:*.a_no_drop c:*.a_enter_main_only c:*.a_merge_keeps_open c:*.a_closed_after_mark c:*.a_slot_holds c:*.a_slot_distinct c:*.a_entry_queued
select -set order c:*.a_count_balance c:*.a_track_turn c:*.a_track_place c:*.a_track_slot c:*.a_track_pop
select -set records c:*.a_closed_offered c:*.a_alloc_on_miss c:*.a_pop_payload c:*.a_entry_payload c:*.a_open_key_unique c:*.a_rec_hold

queue: chformal -assert -remove @order @records
queue: cutpoint w:u_cam.g_entry?*.key_q
order: chformal -assert -remove @records
order: chformal -assert -assert2assume @queue
order: cutpoint w:u_cam.g_entry?*.key_q
records: chformal -assert -assert2assume @queue @order
reach: chformal -assert -remove
opt_clean

[files]
../../rtl/cm_assert.svh
../../rtl/cm_repair_pkg.sv
../../rtl/cm_mbist_pkg.sv
../../rtl/cm_clk_gate.sv
cm_rf_1r1w_twin.sv
../../rtl/cm_mbist_cam.sv
cm_cam_props.sv
cm_cam_bind.sv
cm_cam_formal.sv
