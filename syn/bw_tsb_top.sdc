# Birdwing-TSB timing constraints, ASAP7 units (ps)

# Clocks, with pclk at the top of its range (200 MHz)
set core_period 1667
set apb_period 5000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# Clock crossings
# The bridge request and acknowledge, the core reset state and the interrupt
# cross through synchronizers, so the false paths end at their first stages
# only. Later stages take their data from the same clock and are timed.
set bridge u_apb_bridge
set_false_path -from [get_clocks clk] -to [get_cells [list *$bridge.u_ack_sync.stage_q* \
    *$bridge.u_core_reset_sync.stage_q* *u_irq_sync.stage_q*]]
set_false_path -from [get_clocks pclk] -to [get_cells *$bridge.u_req_sync.stage_q*]

# The bridge captures its request fields and its response straight into the
# other clock, a synchronizer delay after their launch. Bound them by one core
# period from the launching flop, without the clock trees, which are not
# balanced between the two clocks. Hold has no meaning on these paths.
set bundle_delay $core_period
set request_from [get_cells *$bridge.apb_req_data_q*]
set request_to [get_cells *$bridge.core_req_q*]
set response_from [get_cells [list *$bridge.core_rsp_error_q* *$bridge.core_rsp_rdata_q*]]
set response_to [get_cells [list *$bridge.apb_error_q* *$bridge.apb_rdata_q*]]
set_max_delay $bundle_delay -ignore_clock_latency -from $request_from -to $request_to
set_max_delay $bundle_delay -ignore_clock_latency -from $response_from -to $response_to
set_false_path -hold -from $request_from -to $request_to
set_false_path -hold -from $response_from -to $response_to

# Core-synchronous ports: a third of the cycle outside, in both directions
set core_inputs [list phy_rx_valid* phy_rx_data* phy_rx_ctrl* tim_valid tim_kind tim_timestamp* up_tready* up_xoff*]
set core_outputs [list fe_hold* up_tdata* up_tvalid* up_tlast*]
set_input_delay -clock clk -max [expr {$core_period / 3}] [get_ports $core_inputs]
set_input_delay -clock clk -min 50 [get_ports $core_inputs]
set_output_delay -clock clk -max [expr {$core_period / 3}] [get_ports $core_outputs]
set_output_delay -clock clk -min 50 [get_ports $core_outputs]

# APB ports
set apb_inputs [list paddr* psel penable pwrite pwdata* pstrb* pprot*]
set apb_outputs [list prdata* pready pslverr irq]
set_input_delay -clock pclk -max [expr {$apb_period / 3}] [get_ports $apb_inputs]
set_input_delay -clock pclk -min 100 [get_ports $apb_inputs]
set_output_delay -clock pclk -max [expr {$apb_period / 3}] [get_ports $apb_outputs]
set_output_delay -clock pclk -min 100 [get_ports $apb_outputs]

# Resets enter through synchronizers and are timed as data pins only after placement
set_false_path -from [get_ports {rst_n presetn}]
