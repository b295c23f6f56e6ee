# =============================================================================
# layout_check.tcl : routed nets and corner slacks of the final layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/layout_check.rpt
set channel [open $report w]
close $channel

proc section {report title} {
  set channel [open $report a]
  puts $channel "section $title"
  close $channel
}

# =============================================================================
# Setup and hold at both corners
# =============================================================================
# A path into a latch of a register file borrows time and shows zero slack,
# which would hide the worst flop path, so setup ends at flops, clock gate
# enables and outputs, and the latches get sections of their own.
set ends [concat [all_registers -edge_triggered -data_pins] [all_outputs]]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell ref_name] eq "sg13g2_lgcp_1"} {
    lappend ends [get_pins [get_full_name $cell]/GATE]
  }
}
set latch_pins [all_registers -level_sensitive -data_pins]

foreach scene {slow fast} {
  section $report "max $scene"
  report_checks -path_delay max -scenes $scene -to $ends -digits 3 >> $report
  section $report "min $scene"
  report_checks -path_delay min -scenes $scene -digits 3 >> $report
  section $report "latches $scene"
  if {[llength $latch_pins] > 0} {
    report_checks -path_delay max -scenes $scene -to $latch_pins -digits 3 >> $report
  }
}

# =============================================================================
# Routing
# =============================================================================
# Every signal net with a driver and a load must carry routed wire
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

section $report routing
set channel [open $report a]
puts $channel "unrouted nets [llength $unrouted]"
foreach name $unrouted {
  puts $channel "unrouted $name"
}
close $channel
