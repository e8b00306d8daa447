# Birdwing-TSB timing constraints, ASAP7 units (ps)

set core_period 1667
set apb_period 10000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# The bridge crosses between the two clocks through synchronizers only
set_clock_groups -asynchronous -group {clk} -group {pclk}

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
