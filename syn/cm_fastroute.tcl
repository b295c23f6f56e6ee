# =============================================================================
# cm_fastroute.tcl : routing layers and global route capacity
# =============================================================================

# The stock adjustment of 0.05 left Metal4 and Metal5 almost empty and the
# detailed router with tens of thousands of Metal2 shorts next to the pins.
# Metal2 and Metal3 give up more capacity, so global route lifts long nets.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)

set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.35
set_global_routing_layer_adjustment Metal4 0.15
set_global_routing_layer_adjustment Metal5 0.15
