# Buffer manager constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Page takes, from page assembly's lane take logic
constrain_inputs pa_bm_page_take* $from_logic $input_hold

# Ordered writes. The valid is one compare on the write queue's count flop,
# and the entry is read through the queue's index multiplexer.
constrain_inputs pa_bm_wr* $from_logic $input_hold
constrain_inputs pa_bm_wr_valid $from_register $input_hold

# Releases, from the slice table's flops (rel_valid_q, rel_q)
constrain_inputs {st_bm_rel_valid st_bm_rel*} $from_register $input_hold

# Restart, from the configuration flop (restart_q)
constrain_inputs cfg_bm_restart $from_register $input_hold

# Lane reads, from each lane's request flops
constrain_inputs {fmt_bm_req_valid* fmt_bm_req*} $from_register $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Ready queue and write ready, into page assembly's take and write logic
constrain_outputs {bm_pa_page_valid* bm_pa_page* bm_pa_wr_ready} $to_logic $output_hold

# Flush, release and chain reports, compared with slot and link numbers in
# the slice table and the lanes
constrain_outputs {bm_st_flush_valid bm_st_flush_slot* bm_st_rel_ready bm_st_rel_done_valid bm_st_rel_done_slot*} $to_logic $output_hold
constrain_outputs {bm_chain_final_valid bm_chain_final*} $to_logic $output_hold

# Lane grants and responses, into each lane's request and walk logic
constrain_outputs {bm_fmt_req_ready* bm_fmt_rsp_valid* bm_fmt_rsp*} $to_logic $output_hold

# Occupancy, compared with thresholds in admission control, the monitor and
# the configuration unit, and error events, into the monitor's counters
constrain_outputs {bm_mon_occupancy* bm_mon_ecc*} $to_logic $output_hold
