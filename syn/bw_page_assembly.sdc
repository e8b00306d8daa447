# Page assembly constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Items and tokens, from the router's output buffer flops (out_valid_q)
constrain_inputs {rtr_pa_valid* rtr_pa_item*} $from_register $input_hold

# Ready, into the router's output buffer fire and free logic
constrain_outputs pa_rtr_ready $to_logic $output_hold

# Ready queue head and write ready, from the buffer manager's head flops and
# its write input register
constrain_inputs {bm_pa_page_valid* bm_pa_page* bm_pa_wr_ready} $from_register $input_hold

# Head pages, which cross the buffer manager's die from their flops and go
# through the take logic here, so the logic class
constrain_inputs bm_pa_page $from_logic $input_hold

# Page takes, into the ready queue's pop logic
constrain_outputs pa_bm_page_take* $to_logic $output_hold

# Ordered write, formed by logic in the cycle and taken straight into the
# buffer manager's write input register, so it takes the late class. The
# pattern also takes the valid flag, which the next line sets again.
constrain_outputs pa_bm_wr* $to_late $output_hold

# Write valid, from its flop into the buffer manager's write input register
constrain_outputs pa_bm_wr_valid $to_register $output_hold

# Chain, truncation and page reports, into the slice table's event logic
constrain_outputs {pa_st_chain_valid pa_st_chain_slot* pa_st_chain_link* pa_st_trunc_valid pa_st_trunc_slot* pa_st_page_valid* pa_st_page_slot*} $to_logic $output_hold

# Hit outcomes, into the monitor's first flops
constrain_outputs {pa_mon_valid* pa_mon_event*} $to_register $output_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n
