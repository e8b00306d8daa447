# Slice table constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Run control, sets and arm requests, from configuration flops (snap_set_q)
constrain_inputs cfg_st_* $from_register $input_hold

# Arm result, status and trigger hold, into the job logic and read multiplexer
constrain_outputs st_cfg_* $to_logic $output_hold

# Local time, from the timebase through its tree
constrain_inputs tbase_st_local_time* $from_tree $input_hold

# Window events, into the router's open and close handshakes, its window end
# adder and its mask compares
constrain_outputs {st_rtr_open_valid st_rtr_open* st_rtr_close_valid st_rtr_next_mask* st_rtr_armed_mask* st_rtr_started st_rtr_running st_rtr_run_start_time* st_rtr_drop_waiting} $to_logic $output_hold

# Close slot and window tag, straight into router flops (close_slot_q, view_tag_q)
constrain_outputs {st_rtr_close_slot* st_rtr_window_tag*} $to_register $output_hold

# Router ready flags, decoded from its window and token state
constrain_inputs {rtr_st_open_ready rtr_st_close_ready rtr_st_drop_busy} $from_logic $input_hold

# Beyond-window and far flags, the close gate and drop requests, from router
# flops (beyond_q, far_q, depth_hold_q, drop_valid_q)
constrain_inputs {rtr_st_beyond rtr_st_far rtr_st_depth_hold rtr_st_beyond_tag* rtr_st_drop_valid rtr_st_drop_time*} $from_register $input_hold

# Forecast candidate, read through the slot multiplexers into the tracker's
# candidate flops (cand_q). It is formed by logic in the cycle, because a flop
# here would make the forecast a cycle older than the specification allows,
# so it takes the late class. The pattern also takes the valid flag, which
# the next line sets again.
constrain_outputs st_wm_cand* $to_late $output_hold

# Oldest slice, run flags and candidate valid, into the tracker's stage logic
constrain_outputs {st_wm_run_start st_wm_running st_wm_oldest_valid st_wm_oldest* st_wm_cand_valid} $to_logic $output_hold

# Closes, dead links and forecasts, from the tracker's last stage flops
constrain_inputs wm_st_* $from_register $input_hold

# Chain, truncation and page reports, from page assembly's report flops
constrain_inputs pa_st_* $from_register $input_hold

# Final chains, flushes and release handshakes, from buffer manager flops
# (chain_final_valid_q, flush_valid_q, busy_q, done_q)
constrain_inputs {bm_chain_final_valid bm_chain_final* bm_st_*} $from_register $input_hold

# Release request, into the buffer manager's input register
constrain_outputs {st_bm_rel_valid st_bm_rel*} $to_register $output_hold

# Overload and forced close, from admission flops (overload_q, force_q)
constrain_inputs {adm_st_overload adm_st_force} $from_register $input_hold

# Set, run state and counts, into the thresholds and hold mask
constrain_outputs st_adm_* $to_logic $output_hold

# Truncation, forced close and drop events, straight into admission flops
# (events_q, drop_ahead_s1)
constrain_outputs {st_adm_truncated st_adm_forced st_adm_drop_ahead} $to_register $output_hold

# Records, into the scheduler's lane pick and through it to the lanes
constrain_outputs {st_us_rec_valid st_us_rec*} $to_logic $output_hold

# Record taken and the lane that takes it, from the scheduler's lane pick. Last
# beats are the uplink handshake on the chip pins, gated by the uplink flops.
constrain_inputs {us_st_rec_ready us_st_start_lane* us_st_last_beat*} $from_logic $input_hold

# Lane done and slot lookups, from lane flops (fmt_st_done_valid, lookup_slot_q)
constrain_inputs {fmt_st_done_valid* fmt_st_done* fmt_st_view_slot*} $from_register $input_hold

# Slice done and slot views, into each lane's record logic and view selects
constrain_outputs {st_fmt_done_valid st_fmt_done* st_fmt_view*} $to_logic $output_hold

# Trigger lookups, events and floor, from matcher flops (look_id_q, ev_q, floor_q)
constrain_inputs trig_st_* $from_register $input_hold

# Run flags, keep cursor, lookups and event ready, into matcher logic
constrain_outputs st_trig_* $to_logic $output_hold

# Latency, into the monitor's first flops (latency_s1)
constrain_outputs st_mon_latency* $to_register $output_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n
