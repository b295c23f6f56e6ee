# =============================================================================
# cm_collar_pins.tcl : collar pins grouped by data bit
# =============================================================================

# Pins of one data bit sit side by side, as beside a macro's data pins, so
# that the return feed-through and the write-data multiplexer of each bit
# stay within their port budgets.
proc bit_pins {first last names} {
  set pins {}
  for {set bit $first} {$bit <= $last} {incr bit} {
    foreach name $names {
      lappend pins "$name\[$bit\]"
    }
  }
  return $pins
}

set return_names {ret_i ret_o mem_rdata_i func_rdata_o}
set write_names {tbus_req_i func_wdata_i mem_wdata_o}

set_io_pin_constraint -region bottom:* -group -order -pin_names [bit_pins 0 127 $return_names]
set_io_pin_constraint -region top:* -group -order -pin_names [bit_pins 128 255 $return_names]
set_io_pin_constraint -region left:* -group -order -pin_names [bit_pins 0 127 $write_names]
set_io_pin_constraint -region right:* -group -order -pin_names [bit_pins 128 255 $write_names]
