# APB bridge constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# APB clock at the top of its range (200 MHz), as at the top
set apb_period 5000
create_clock -name pclk -period $apb_period [get_ports pclk]
set apb_pin [expr {round($apb_period / 3.0) + $pin_route}]

# The top's virtual clocks time only the core ports, and no path joins those
# ports to a pclk flop. Keep them apart from pclk, so the tree builder does
# not delay the pclk tree towards their insertion delay.
set_clock_groups -asynchronous -group {clk_top clk_top_hold} -group {pclk}

# Clock crossings
# The request, the acknowledge and the core reset cross through synchronizers,
# so the false paths end at their first stages only. Later stages take their
# data from the same clock and are timed as usual.
set_false_path -from [get_clocks clk] -to [get_cells {u_ack_sync.stage_q* u_core_reset_sync.stage_q*}]
set_false_path -from [get_clocks pclk] -to [get_cells u_req_sync.stage_q*]

# The request fields and the response are captured straight into the other
# clock, a synchronizer delay after their launch. Bound them by one core
# period from the launching flop, without the clock trees, which are not
# balanced between the two clocks. Hold has no meaning on these paths.
set bundle_delay $core_period
set request_from [get_cells apb_req_data_q*]
set request_to [get_cells core_req_q*]
set response_from [get_cells {core_rsp_error_q* core_rsp_rdata_q*}]
set response_to [get_cells {apb_error_q* apb_rdata_q*}]
set_max_delay $bundle_delay -ignore_clock_latency -from $request_from -to $request_to
set_max_delay $bundle_delay -ignore_clock_latency -from $response_from -to $response_to
set_false_path -hold -from $request_from -to $request_to
set_false_path -hold -from $response_from -to $response_to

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
