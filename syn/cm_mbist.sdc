# =============================================================================
# cm_mbist.sdc : clock and port constraints of every block
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clk_period 15.6

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# =============================================================================
# Port delays
# =============================================================================
# Each port is half of a flop-to-flop path to a neighbour on the same clock.
# The neighbour keeps 30% of the period for its clock-to-output or setup and
# the wire, which leaves 40% for a collar feed-through (bus to macro pins).
set io_max [expr {0.3 * $clk_period}]

# A neighbour hangs on the chip's balanced clock tree, which is at least as
# deep as the controller's own (about 1.5 ns at the slow corner), so its data
# changes no earlier than that after the ideal edge.
set in_min 1.5

# A receiver on that tree samples at the insertion delay at which this block
# launches, and the library's clock-to-output exceeds its hold time.
set out_min 0.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $io_max  $data_inputs
set_input_delay  -clock clk_i -min $in_min  $data_inputs
set_output_delay -clock clk_i -max $io_max  [all_outputs]
set_output_delay -clock clk_i -min $out_min [all_outputs]

# Neighbour drive and load
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.01 [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================
# rst_ni is asynchronous. It reaches the flops only through two-flop reset
# synchronizers, and the handshakes are gated by the internal reset. Only the
# fuse macro's strobe, pulse and enable take the pin directly, and the macro
# is not clocked logic, so no path from the pin is timed.
set_false_path -from [get_ports rst_ni]

# start_i is a tester pin with no clock relation, and it feeds only a
# two-flop synchronizer.
set start_pin [get_ports -quiet start_i]
if {[llength $start_pin] > 0} {
  set_false_path -from $start_pin
}

# The fuse controller's distribute request and supply-good inputs come from
# other reset and supply domains and feed only two-flop synchronizers.
foreach async_pin {dist_req_i fuse_supply_ok_i} {
  set pin [get_ports -quiet $async_pin]
  if {[llength $pin] > 0} {
    set_false_path -from $pin
  }
}
