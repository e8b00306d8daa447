# APB bridge constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# APB clock, as at the top
set apb_period 10000
create_clock -name pclk -period $apb_period [get_ports pclk]
set_clock_groups -asynchronous -group {clk clk_top clk_top_hold} -group {pclk}
set apb_pin [expr {round($apb_period / 3.0) + $pin_route}]

# APB pins, with the top's own third of the APB cycle
constrain_inputs {paddr* psel penable pwrite pwdata* pstrb* pprot*} $apb_pin 100 pclk
constrain_outputs {prdata* pready pslverr} $apb_pin 100 pclk

# Register request, decoded by the configuration unit before its flops
constrain_outputs {apb_cfg_req_valid apb_cfg_req*} $to_logic $output_hold

# Register response (rsp_valid_q, rsp_q)
constrain_inputs {cfg_apb_rsp_valid cfg_apb_rsp*} $from_register $input_hold

# Resets, each from its own synchronizer. The core reset goes into the
# reset stage only.
constrain_reset rst_n
constrain_inputs presetn $from_register $input_hold pclk
