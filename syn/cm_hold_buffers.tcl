# =============================================================================
# cm_hold_buffers.tcl : hold buffer limit of the bus stages
# =============================================================================

# Each return input of a bus stage may change at the ideal clock edge and
# reaches a flop clocked after the stage's insertion delay, so every one of
# them takes a hold buffer at the fast corner. Those are more buffers than
# the resizer's default limit of 20% of the instances, so its timing repair
# gets a higher limit here.
rename repair_timing_helper cm_flow_repair_timing_helper

proc repair_timing_helper {args} {
  cm_flow_repair_timing_helper -max_buffer_percent 60 {*}$args
}
