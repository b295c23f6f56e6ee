// =============================================================================
// cm_tb_backdoor.vlt : testbench write access to gated registers
// =============================================================================

`verilator_config

// The counter saturation tests load the diagnosis counters from C++, since
// 2^32 events are out of reach of a simulated run
public_flat_rw -module "cm_gated_reg" -var "value_q"
