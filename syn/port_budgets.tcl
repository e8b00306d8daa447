# Port budgets of the unit layouts, ASAP7 units (ps)

set core_period 1667

# Budget classes
#   register: the neighbour launches or captures at a flop next to the port,
#     which leaves it a quarter of the cycle for its flop and the route
#   logic: the neighbour has logic between its flop and the port, so the
#     cycle is split in half
#   tree: a flop of the neighbour drives many units across the die through
#     a buffer tree, which is given half the cycle
#   pin: the top's own third of the cycle at the chip pin plus a tenth for
#     the route between the pin and the unit
#   pin hold: the top's own minimum delay at the core clock's chip pins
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
set pin_hold 50

proc constrain_inputs {ports max min {clock clk}} {
  set_input_delay -clock $clock -max $max [get_ports $ports]
  set_input_delay -clock $clock -min $min [get_ports $ports]
}

proc constrain_outputs {ports max min {clock clk}} {
  set_output_delay -clock $clock -max $max [get_ports $ports]
  set_output_delay -clock $clock -min $min [get_ports $ports]
}
