# Admission control constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Buffer manager page count (used_q), which crosses that unit's die and goes
# through the threshold compares here, so the logic class
constrain_inputs bm_adm_used* $from_logic $input_hold

# Slice table flops (cur_set_q, next_dropped_q)
constrain_inputs {st_adm_set* st_adm_drop_ahead} $from_register $input_hold

# Slice table decodes of its run state and slot count, and its drain and close
# flops, kept in the logic class
constrain_inputs {st_adm_active st_adm_free_slots* st_adm_drainable st_adm_truncated st_adm_forced} $from_logic $input_hold

# Router and watermark flops (waiting_q, armed_hold_q, dead_q, passed_s2)
constrain_inputs {rtr_adm_waiting* rtr_adm_armed_hold* wm_adm_dead* wm_adm_passed*} $from_register $input_hold

# Receiver buffer fill levels (level_q in each receiver)
constrain_inputs rx_adm_level* $from_register $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Overload and forced close, decoded by the slice table before its flops
constrain_outputs {adm_st_overload adm_st_force} $to_logic $output_hold

# Status, through the configuration read multiplexer into rsp_q
constrain_outputs {adm_cfg_overload adm_cfg_hold*} $to_logic $output_hold

# Events, into the monitor's first flops (adm_events_s1)
constrain_outputs adm_mon_events* $to_register $output_hold

# Crowded live links, into the router's close gate (depth_hold_q)
constrain_outputs adm_rtr_crowded* $to_logic $output_hold

# Hold, to the chip pins
constrain_outputs fe_hold* $to_pin $pin_hold
