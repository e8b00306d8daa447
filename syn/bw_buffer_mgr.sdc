# Buffer manager constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Page takes, from page assembly's lane take logic. This is the one input
# that is not registered, because page assembly must see an exact offer every
# cycle. The take only selects among next states that the ready queue has
# formed from its own flops, so it stays in the logic class.
constrain_inputs pa_bm_page_take* $from_logic $input_hold

# Ordered write, which page assembly forms by logic in the cycle and which
# goes straight into the write input register, so it takes the late class.
# The pattern also takes the valid flag, which the next line sets again.
constrain_inputs pa_bm_wr* $from_late $input_hold

# Write valid, releases, restart and lane reads, each into an input register
# at the port
constrain_inputs pa_bm_wr_valid $from_register $input_hold
constrain_inputs {st_bm_rel_valid st_bm_rel*} $from_register $input_hold
constrain_inputs cfg_bm_restart $from_register $input_hold
constrain_inputs {fmt_bm_req_valid* fmt_bm_req*} $from_register $input_hold

# Reset, from the core reset synchronizer into the root reset stage
constrain_reset rst_n

# Every output leaves from a flop, apart from the page count, which a
# registered select picks from two flopped forms
constrain_outputs {bm_pa_page_valid* bm_pa_wr_ready} $to_register $output_hold
constrain_outputs {bm_st_flush_valid bm_st_flush_slot* bm_st_rel_ready bm_st_rel_done_valid bm_st_rel_done_slot*} $to_register $output_hold
constrain_outputs {bm_chain_final_valid bm_chain_final*} $to_register $output_hold
constrain_outputs {bm_fmt_req_ready* bm_fmt_rsp_valid* bm_fmt_rsp*} $to_register $output_hold
constrain_outputs {bm_mon_occupancy* bm_mon_ecc*} $to_register $output_hold

# Ready queue head pages, request ready, read responses, final chains and the
# page count cross the die from their flops and arrive 440 to 562 ps after
# the edge, later than the register class allows. Each receiver has logic
# before its flop, so these take the logic class on both sides.
constrain_outputs {bm_pa_page bm_fmt_req_ready* bm_fmt_rsp bm_chain_final bm_mon_occupancy*} $to_logic $output_hold
