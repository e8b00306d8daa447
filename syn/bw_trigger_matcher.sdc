# Trigger matcher constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Extended triggers, from the local time unit's flops (trig_valid_s3)
constrain_inputs {tbase_trig_valid tbase_trig_time* tbase_trig_negative} $from_register $input_hold

# Local time, from local_time_q through the tree that reaches every receiver
constrain_inputs tbase_local_time* $from_tree $input_hold

# Trigger latency register (trigger_latency_q)
constrain_inputs cfg_trig_latency* $from_register $input_hold

# Slice table flops (release_id_q and the look-up result)
constrain_inputs {st_trig_keep_id* st_trig_look*} $from_register $input_hold

# Run state from the slice table, its start from a flop and the running flag decoded
constrain_inputs {st_trig_start st_trig_running} $from_logic $input_hold

# Event ready, from a slice table flop (event_ready_q), timed in the logic
# class, the tighter of the two for the take logic behind it
constrain_inputs st_trig_ev_ready $from_logic $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Look-up slice, event and trigger floor, each subtracted, compared or
# decoded by the slice table before a flop
constrain_outputs {trig_st_look_id* trig_st_ev_valid trig_st_ev* trig_st_floor*} $to_logic $output_hold

# Events, formed by logic in the cycle and taken straight into the
# monitor's first flops (trig_events_s1), so the late class
constrain_outputs trig_mon_events* $to_late $output_hold
