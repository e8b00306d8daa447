# Watermark tracker constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Link times and pending links, from the router's flops (wm_valid_q, wm_time_q,
# pending_q)
constrain_inputs {rtr_wm_valid* rtr_wm_time* rtr_wm_pending*} $from_register $input_hold

# Receiver activity and newest times (word_valid_s1, capture_valid_s9,
# capture_age_s9 in each receiver)
constrain_inputs {rx_wm_activity* rx_wm_capture* rx_wm_age*} $from_register $input_hold

# Timeout register (link_timeout_q)
constrain_inputs cfg_wm_link_timeout* $from_register $input_hold

# Run start from a slice table port flop, and the run flag decoded from its
# run state flop. Both keep the logic class.
constrain_inputs {st_wm_run_start st_wm_running} $from_logic $input_hold

# Dispatch candidate, formed by the slice table's slot multiplexers in the
# cycle and taken straight into the candidate flops (cand_q), in the late
# class. The pattern also takes the valid flag, which the next line sets again.
constrain_inputs st_wm_cand* $from_late $input_hold

# Oldest open slice from slice table port flops, and the candidate valid
# decoded there. They keep the logic class.
constrain_inputs {st_wm_oldest_valid st_wm_oldest* st_wm_cand_valid} $from_logic $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Close result and forecast, compared with the oldest and candidate IDs in
# the slice table
constrain_outputs {wm_st_close_valid wm_st_close_id* wm_st_forecast_valid wm_st_forecast_id* wm_st_forecast*} $to_logic $output_hold

# Dead links, masked into every slot of the slice table and read through the
# configuration read multiplexer
constrain_outputs {wm_st_dead_mask* wm_cfg_dead_mask*} $to_logic $output_hold

# Passed links, into admission control's hold logic
constrain_outputs wm_adm_passed* $to_logic $output_hold

# Timeouts, into the monitor's first flops (timeout_s1)
constrain_outputs wm_mon_timeout* $to_register $output_hold
