# Hit router constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Receiver valid flags, one compare on each buffer's count flop (visible_count_q)
constrain_inputs rx_rtr_valid* $from_register $input_hold

# Receiver items, selected between each buffer's window and store registers
# and taken straight into the head flops (head_item_q), so the late class
constrain_inputs rx_rtr_item* $from_late $input_hold

# Receiver overflow events, from the receivers' last event flops (events_s5)
constrain_inputs rx_rtr_overflow* $from_register $input_hold

# Ready, into each receiver buffer's pop logic
constrain_outputs rtr_rx_ready* $to_logic $output_hold

# Window events and run state, from slice table flops (open_q, close_slot_q,
# next_set_q, started_q, run_start_time_q, window_tag_q, drop_q)
constrain_inputs {st_rtr_open_valid st_rtr_open* st_rtr_close_valid st_rtr_close_slot* st_rtr_next_mask* st_rtr_started st_rtr_run_start_time* st_rtr_window_tag* st_rtr_drop_waiting} $from_register $input_hold

# Running flag and armed mask, decoded from the slice table's run state and arm flops
constrain_inputs {st_rtr_running st_rtr_armed_mask*} $from_logic $input_hold

# Arm requests and results, from configuration and slice table flops
# (arm_valid_q, snap_target_q, snap_set_q, arm_done_q, arm_accepted_q)
constrain_inputs {cfg_st_arm_valid cfg_st_arm_target* cfg_st_arm_policy* st_cfg_arm_done st_cfg_arm_accepted} $from_register $input_hold

# Ready flags, beyond-window and far requests and drops, into the slice table's
# open, close, drop and far credit logic and its window tag and drop time compares
constrain_outputs {rtr_st_open_ready rtr_st_close_ready rtr_st_beyond rtr_st_far rtr_st_beyond_tag* rtr_st_drop_busy rtr_st_drop_valid rtr_st_drop_time*} $to_logic $output_hold

# Waiting links and the armed HOLD heads, into admission control's hold logic
constrain_outputs {rtr_adm_waiting* rtr_adm_armed_hold*} $to_logic $output_hold

# Crowded live links, from admission control's flops (crowded_q)
constrain_inputs adm_rtr_crowded* $from_register $input_hold

# Close gate, from the gate flop (depth_hold_q) into the slice table's far credit logic
constrain_outputs rtr_st_depth_hold $to_logic $output_hold

# Items and tokens, into page assembly's accept logic and chain compares
constrain_outputs {rtr_pa_valid* rtr_pa_item*} $to_logic $output_hold

# Ready, from page assembly's ready flop (ready_q)
constrain_inputs pa_rtr_ready $from_register $input_hold

# Link times and pending links, into the tracker's link compares and pending-clear counters
constrain_outputs {rtr_wm_valid* rtr_wm_time* rtr_wm_pending*} $to_logic $output_hold

# Drop events, into the monitor's first flops (rtr_valid_s1)
constrain_outputs {rtr_mon_valid* rtr_mon_event*} $to_register $output_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n
