# Configuration and epoch controller constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Register requests, from the bridge's flops
constrain_inputs {apb_cfg_req_valid apb_cfg_req*} $from_register $input_hold

# Responses, into the bridge's flops
constrain_outputs {cfg_apb_rsp_valid cfg_apb_rsp*} $to_register $output_hold

# Monitor request, from flops here into the monitor's decode
constrain_outputs {cfg_mon_req_valid cfg_mon_req*} $to_logic $output_hold

# Monitor response, decoded by the monitor's read multiplexer before its port
constrain_inputs {mon_cfg_rsp_valid mon_cfg_rsp*} $from_logic $input_hold

# Slice table arm result, run state and trigger hold, partly decoded there
constrain_inputs {st_cfg_arm_done st_cfg_arm_accepted st_cfg_arm_reason* st_cfg_status* st_cfg_trig_busy} $from_logic $input_hold

# Dead links, overload and hold, some through logic in their units
constrain_inputs {wm_cfg_dead_mask* adm_cfg_overload adm_cfg_hold*} $from_logic $input_hold

# Page count, from the buffer manager's count flops across its die and
# through the peak compare here, so the logic class
constrain_inputs bm_cfg_occupancy* $from_logic $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Run control, sets and arm requests, from flops here into the slice table,
# the buffer manager, local time, the tracker and the matcher, which fan
# them out through logic
constrain_outputs {cfg_st_start cfg_st_run* cfg_st_set* cfg_st_stop cfg_st_arm_valid cfg_st_arm*} $to_logic $output_hold
constrain_outputs {cfg_tbase_load cfg_tbase_time* cfg_wm_link_timeout* cfg_trig_latency*} $to_logic $output_hold

# Restart, into the buffer manager's input register
constrain_outputs cfg_bm_restart $to_register $output_hold

# Interrupt events, into the monitor's flops
constrain_outputs cfg_mon_irq_events* $to_register $output_hold
