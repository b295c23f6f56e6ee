# =============================================================================
# cm_mbist.sdc : clock and port constraints of every block
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clk_period 15.6

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# =============================================================================
# Default port delays
# =============================================================================
# A port without a budget below is half of a flop-to-flop path to a
# neighbour on the same clock. The neighbour keeps 30% of the period for its
# clock-to-output or setup and the wire.
set io_max [expr {0.3 * $clk_period}]

# A neighbour's flops hang on the same balanced tree as this block's, and its
# clock-to-output is positive, so its data cannot change before the ideal edge.
# Its insertion delay is not counted, because the fast corner's is smaller
# than the slow corner's and the hold check binds at the fast corner.
set in_min 0.0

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
# Test bus budgets
# =============================================================================
# The return channel is combinational through eight collars between two
# registers, and the selection and request pass the return-only stages as
# wires on their way to the last eight collars. Both chains must fit one
# period at the slow corner, so each block gets its own share of it. Both
# run along the same groups of eight collars, so they share one wire term.
set group_wire  1.5 ;# wire along a group of eight collars and its stage

# Return channel
set ret_launch  6.0 ;# macro read data at mem_rdata_i, or a stage's ret_o, valid
set ret_collar  0.6 ;# collar ret_i or mem_rdata_i to ret_o, eight in a segment
set ret_capture 2.6 ;# controller tbus_rdata_i, or a stage's ret_i, to its register

# Selection and request. The collar's share is the largest because its
# test-mode select fans out to every macro input.
set req_launch  3.0 ;# controller tbus_sel_o and tbus_req_o valid after the edge
set req_stage   0.8 ;# stage sel_i and req_i to sel_o and req_o, three to the last
set req_collar  2.0 ;# collar bus or functional inputs to its mem_* outputs
set req_setup   1.0 ;# macro setup

set ret_chain [expr {$ret_launch + $group_wire + 8 * $ret_collar + $ret_capture}]
set req_chain [expr {$req_launch + 4 * $group_wire + 3 * $req_stage + $req_collar + $req_setup}]
if {$ret_chain > $clk_period || $req_chain > $clk_period} {
  error "test bus budgets exceed the period: return $ret_chain ns, request $req_chain ns"
}

# Latest arrivals: the return at the first collar of a segment, the
# selection and request at collars 24 to 31 and at the third stage
set ret_at_collar [expr {$ret_launch + $group_wire + 7 * $ret_collar}]
set req_at_collar [expr {$req_launch + 4 * $group_wire + 3 * $req_stage}]
set req_at_stage  [expr {$req_launch + 3 * $group_wire + 2 * $req_stage}]

proc bus_input {delay patterns} {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk_i -max $delay $ports
  }
}

proc bus_output {delay patterns} {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] > 0} {
    set_output_delay -clock clk_i -max $delay $ports
  }
}

# Controller
bus_input  [expr {$clk_period - $ret_capture}] tbus_rdata_i
bus_output [expr {$clk_period - $req_launch}] {tbus_sel_o tbus_req_o}

# Bus stage, told apart from a collar by its selection input
if {[llength [get_ports -quiet sel_i]] > 0} {
  bus_input  [expr {$clk_period - $ret_capture}] ret_i
  bus_output [expr {$clk_period - $ret_launch}] ret_o
  bus_input  $req_at_stage {sel_i req_i}
  bus_output [expr {$clk_period - $req_at_stage - $req_stage}] {sel_o req_o}
}

# Collar. Its functional inputs share the macro multiplexer with the bus, and
# its functional read data is the macro's read data passed on.
if {[llength [get_ports -quiet tbus_sel_i]] > 0} {
  bus_input  $ret_at_collar {ret_i mem_rdata_i}
  bus_output [expr {$clk_period - $ret_at_collar - $ret_collar}] {ret_o func_rdata_o}
  bus_input  $req_at_collar {tbus_sel_i tbus_req_i func_ce_i func_we_i func_addr_i func_wdata_i}
  bus_output [expr {$clk_period - $req_at_collar - $req_collar}] \
    {mem_ce_o mem_we_o mem_addr_o mem_wdata_o mem_row_en_o mem_row_o mem_io_en_o mem_io_pos_o}

  # The read enable of the collar's own data comes from its register. At the
  # farthest collar of a segment it must reach ret_o as early as the macro's
  # read data does. The maximum delay to an output includes its output delay.
  set own_read_at_ret [expr {$ret_launch + $ret_collar}]
  set_max_delay [expr {$own_read_at_ret + $clk_period - $ret_at_collar - $ret_collar}] \
    -from [all_registers] -to [get_ports ret_o]
}

# =============================================================================
# Exceptions
# =============================================================================
# rst_ni is asynchronous. It reaches flops only as the data of two-flop reset
# synchronizers and as the reset of the fuse controller's macro gate, and the
# handshakes are gated by the internal reset. Only the fuse macro's strobe,
# pulse and enable take the pin directly, and the macro is not clocked logic,
# so no path from the pin is timed.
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
