# =============================================================================
# synth_timing.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt

proc section {report title} {
  set channel [open $report a]
  puts $channel "section $title"
  close $channel
}

# =============================================================================
# Data paths
# =============================================================================
# The reset nets are not buffered before placement, so recovery and removal
# checks are left out, and so are paths launched by the reset synchronizers,
# whose outputs drive every flop of their block.
set sta_recovery_removal_checks_enabled 0

set reset_flops {}
set starts [all_inputs -no_clocks]
foreach flop [all_registers] {
  if {[string match *u_rst_sync* [get_full_name $flop]]} {
    lappend reset_flops $flop
  } else {
    lappend starts $flop
  }
}

# A path into a latch of a register file borrows time and always shows zero
# slack, so flops and outputs are the endpoints here. Paths through the
# latches are timed to the flops behind them, and the latches get a section
# of their own.
set flop_pins [all_registers -edge_triggered -data_pins]
set latch_pins [all_registers -level_sensitive -data_pins]

# Clock gate enables are endpoints too, because their latch is inside a cell
set gate_pins {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell ref_name] eq "sg13g2_lgcp_1"} {
    lappend gate_pins [get_pins [get_full_name $cell]/GATE]
  }
}
set end_pins [concat $flop_pins $gate_pins]

set channel [open $report w]
close $channel

section $report worst
report_checks -path_delay max -scenes slow -from $starts -to [concat $end_pins [all_outputs]] \
  -digits 3 >> $report

section $report latches
if {[llength $latch_pins] > 0} {
  report_checks -path_delay max -scenes slow -from $starts -to $latch_pins -digits 3 >> $report
}

section $report outputs
report_checks -path_delay max -scenes slow -from $starts -to [all_outputs] -digits 3 >> $report

# Worst path into each unit, named by the first level of the hierarchy
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash > 0} {
    dict set units [string range $name 0 [expr {$slash - 1}]] 1
  }
}

foreach unit [lsort [dict keys $units]] {
  section $report "unit $unit"
  set unit_pins {}
  foreach pin $end_pins {
    if {[string match $unit/* [get_full_name $pin]]} {
      lappend unit_pins $pin
    }
  }
  if {[llength $unit_pins] > 0} {
    report_checks -path_delay max -scenes slow -from $starts -to $unit_pins -digits 3 >> $report
  }
}

# =============================================================================
# Reset-launched paths
# =============================================================================
section $report reset
if {[llength $reset_flops] > 0} {
  report_checks -path_delay max -scenes slow -from $reset_flops -digits 3 >> $report
}
