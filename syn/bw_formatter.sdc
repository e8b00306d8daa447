# Formatter lane constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Lane start, the scheduler's lowest idle lane pick (lane_choice). The record
# is the slice table's record select, passed through the scheduler.
constrain_inputs {us_fmt_start_valid us_fmt_rec*} $from_logic $input_hold

# Idle flag, into the scheduler's lane pick and record take logic
constrain_outputs fmt_us_idle $to_logic $output_hold

# Read requests, into the buffer manager's input register of this lane
constrain_outputs {fmt_bm_req_valid fmt_bm_req*} $to_register $output_hold

# Request ready and read responses, from the buffer manager's input register
# and response flops of this lane
constrain_inputs {bm_fmt_req_ready bm_fmt_rsp_valid bm_fmt_rsp*} $from_register $input_hold

# Request ready and response data cross the buffer manager's die from their
# flops and go through the request and walk logic here, so the logic class
constrain_inputs {bm_fmt_req_ready bm_fmt_rsp} $from_logic $input_hold

# Final chains, from the write path flops (chain_final_valid_q)
constrain_inputs {bm_fmt_final_valid bm_fmt_final*} $from_register $input_hold

# Final chains, which cross the buffer manager's die from their flops and go
# through the pending chain logic here, so the logic class
constrain_inputs bm_fmt_final $from_logic $input_hold

# Slice done events, from the slot flops (done_valid_q, done_q)
constrain_inputs {st_fmt_done_valid st_fmt_done*} $from_register $input_hold

# Slot lookup, through the slice table's slot multiplexers into its view flops
constrain_outputs fmt_st_view_slot* $to_logic $output_hold
constrain_inputs st_fmt_view* $from_register $input_hold

# Beats, into the uplink slice's take logic and its data select
constrain_outputs {fmt_us_tvalid fmt_us_tdata* fmt_us_tlast} $to_logic $output_hold

# Beat ready, the inverse of the uplink slice's skid flop
constrain_inputs us_fmt_tready $from_register $input_hold

# Lane done, into the slice table's slot cover and reader count logic
constrain_outputs {fmt_st_done_valid fmt_st_done*} $to_logic $output_hold

# Truncation counts, into the monitor's first flops (trunc_valid_s1)
constrain_outputs {fmt_mon_trunc_valid fmt_mon_trunc*} $to_register $output_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n
