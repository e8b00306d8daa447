# Local time unit constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Timing system stream, from the chip pins
constrain_inputs {tim_valid tim_kind tim_timestamp*} $from_pin $pin_hold

# Run start load, from configuration flops (start_q, snap_start_time_q)
constrain_inputs {cfg_tbase_load cfg_tbase_time*} $from_register $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Local time, subtracted before a flop in the 24 receivers, the slice table
# and the trigger matcher
constrain_outputs tbase_local_time* $to_logic $output_hold

# Tick, into the monitor's first flop (tick_s1)
constrain_outputs tbase_tick $to_register $output_hold

# Extended triggers, compared with the trigger horizon before a flop
constrain_outputs {tbase_trig_valid tbase_trig_time* tbase_trig_negative} $to_logic $output_hold
