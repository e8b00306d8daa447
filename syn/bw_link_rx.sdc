# Link receiver constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# PHY words, from the chip pins
constrain_inputs {phy_rx_valid phy_rx_data* phy_rx_ctrl} $from_pin $pin_hold

# Local time, from local_time_q through the tree that reaches every receiver
constrain_inputs tbase_rx_local_time* $from_tree $input_hold

# Run start from a slice table port flop, kept in the logic class
constrain_inputs st_rx_run_start $from_logic $input_hold

# Ready, the router's alive flag gated by its head flop (head_valid_q)
constrain_inputs rtr_rx_ready $from_logic $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Valid, into the router's head load enable, which fans out to the head flops
constrain_outputs rx_rtr_valid $to_logic $output_hold

# Items, selected between the buffer's two window registers and its store
# register in the cycle and taken straight into the router's head flops
# (head_item_q), so the late class
constrain_outputs rx_rtr_item* $to_late $output_hold

# Fill level, compared with the resume level in admission control
constrain_outputs rx_adm_level* $to_logic $output_hold

# Activity and newest time, into the tracker's age, silence and resume flops
constrain_outputs {rx_wm_activity rx_wm_capture rx_wm_age*} $to_register $output_hold

# Events, through the monitor's error tree, and counters, through its
# snapshot multiplexer
constrain_outputs {rx_mon_events* rx_mon_counters*} $to_logic $output_hold
