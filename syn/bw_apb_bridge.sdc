# APB bridge constraints, ASAP7 units (ps)

set core_period 1667
create_clock -name clk -period $core_period [get_ports clk]

# Port budgets at the top
#   register: the neighbour launches or captures at a flop next to the port,
#     which leaves it a quarter of the cycle for its flop and the route
#   logic: the neighbour has logic between its flop and the port, so the
#     cycle is split in half
#   tree: a flop of the neighbour drives many units across the die through
#     a buffer tree, which is given half the cycle
#   pin: the top's own third of the cycle at the chip pin plus a tenth for
#     the route between the pin and the unit
#   hold: the fastest neighbour flop switches no sooner than 20 ps after the
#     edge at the fast corner, and a neighbour's flop needs 20 ps of hold and
#     clock skew after the edge
set from_register [expr {round($core_period * 0.25)}]
set from_logic [expr {round($core_period * 0.5)}]
set from_tree [expr {round($core_period * 0.5)}]
set to_register [expr {round($core_period * 0.25)}]
set to_logic [expr {round($core_period * 0.5)}]
set pin_route [expr {round($core_period * 0.1)}]
set from_pin [expr {round($core_period / 3.0) + $pin_route}]
set to_pin [expr {round($core_period / 3.0) + $pin_route}]
set input_hold 20
set output_hold -20

proc constrain_inputs {ports max min {clock clk}} {
  set_input_delay -clock $clock -max $max [get_ports $ports]
  set_input_delay -clock $clock -min $min [get_ports $ports]
}

proc constrain_outputs {ports max min {clock clk}} {
  set_output_delay -clock $clock -max $max [get_ports $ports]
  set_output_delay -clock $clock -min $min [get_ports $ports]
}

# APB clock, as at the top
set apb_period 10000
create_clock -name pclk -period $apb_period [get_ports pclk]
set_clock_groups -asynchronous -group {clk} -group {pclk}
set apb_pin [expr {round($apb_period / 3.0) + $pin_route}]

# APB pins, with the top's own third of the APB cycle
constrain_inputs {paddr* psel penable pwrite pwdata* pstrb* pprot*} $apb_pin 100 pclk
constrain_outputs {prdata* pready pslverr} $apb_pin 100 pclk

# Register request, decoded by the configuration unit before its flops
constrain_outputs {apb_cfg_req_valid apb_cfg_req*} $to_logic $output_hold

# Register response (rsp_valid_q, rsp_q)
constrain_inputs {cfg_apb_rsp_valid cfg_apb_rsp*} $from_register $input_hold

# Resets, each from its own synchronizer
constrain_inputs rst_n $from_tree $input_hold
constrain_inputs presetn $from_register $input_hold pclk
