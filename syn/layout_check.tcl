# =============================================================================
# layout_check.tcl : routed nets, corner slacks and port budgets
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
set gate_pins {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell ref_name] eq "sg13g2_lgcp_1"} {
    lappend gate_pins [get_pins [get_full_name $cell]/GATE]
  }
}
set ends [concat [all_registers -edge_triggered -data_pins] $gate_pins [all_outputs]]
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

# Worst hold path of each kind at the fast corner, where hold binds
set inputs [all_inputs -no_clocks]
set register_starts [all_registers -clock_pins]
set register_ends [concat [all_registers -data_pins] $gate_pins]
set hold_groups [list \
  "input to register" $inputs $register_ends \
  "register to register" $register_starts $register_ends \
  "register to output" $register_starts [all_outputs] \
  "input to output" $inputs [all_outputs]]

foreach {kind starts stops} $hold_groups {
  section $report "hold fast $kind"
  if {[llength $starts] > 0 && [llength $stops] > 0} {
    report_checks -path_delay min -scenes fast -from $starts -to $stops -digits 3 >> $report
  }
}

# =============================================================================
# Port budgets
# =============================================================================
# Time that each test bus path of the block needs at the slow corner, against
# the share of the period that the port delays leave it. A path from a port
# is measured from the port's input delay.
proc port_need {report label starts stops} {
  if {[llength $starts] == 0 || [llength $stops] == 0} {
    return
  }
  set path_ends [find_timing_paths -path_delay max -scenes slow -from $starts -to $stops]
  if {[llength $path_ends] == 0} {
    return
  }
  set path_end [lindex $path_ends 0]
  foreach other $path_ends {
    if {[$other slack] < [$path_end slack]} {
      set path_end $other
    }
  }

  # A register's own clock and setup count against the path, an output's
  # output delay or a maximum delay does not
  if {[$path_end is_check]} {
    set budget [get_property [get_clocks clk_i] period]
  } else {
    set budget [sta::time_sta_ui [$path_end data_required_time]]
  }
  set start_path [[$path_end path] start_path]
  if {[[$start_path pin] is_top_level_port]} {
    set budget [expr {$budget - [sta::time_sta_ui [$start_path arrival]]}]
  }
  set need [expr {$budget - [sta::time_sta_ui [$path_end slack]]}]

  set channel [open $report a]
  puts $channel [format "port %s need %.3f budget %.3f" $label $need $budget]
  close $channel
}

set port_paths {
  "tbus_rdata_i to registers" tbus_rdata_i registers
  "registers to tbus_sel_o, tbus_req_o" registers {tbus_sel_o tbus_req_o}
  "ret_i to ret_o" ret_i ret_o
  "mem_rdata_i to ret_o" mem_rdata_i ret_o
  "mem_rdata_i to func_rdata_o" mem_rdata_i func_rdata_o
  "tbus_sel_i, tbus_req_i to mem_*" {tbus_sel_i tbus_req_i} mem_*_o
  "func_* to mem_*" func_*_i mem_*_o
  "ret_i to registers" ret_i registers
  "registers to ret_o" registers ret_o
  "sel_i, req_i to sel_o, req_o" {sel_i req_i} {sel_o req_o}
}

section $report "port budgets"
foreach {label from to} $port_paths {
  set starts [expr {$from eq "registers" ? $register_starts : [get_ports -quiet $from]}]
  set stops [expr {$to eq "registers" ? $register_ends : [get_ports -quiet $to]}]
  port_need $report $label $starts $stops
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
