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
foreach scene {slow fast} {
  foreach delay {max min} {
    section $report "$delay $scene"
    report_checks -path_delay $delay -scenes $scene -digits 3 >> $report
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
