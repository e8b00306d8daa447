# Port budgets of the unit layouts, ASAP7 units (ps)

set core_period 1667

# Clock insertion delay of the top's core clock tree at WC. The top balances
# every unit's flops to the latest of them, and the buffer manager's own tree
# is the longest (759 to 857 ps at WC in its third layout), so every unit is
# timed as if its flops and its neighbours' flops all sat at 800 ps.
set clock_insertion_wc 800

# Budget classes
#   register: the neighbour launches or captures at a flop next to the port.
#     A launching neighbour gets a third of the cycle for its flop, its output
#     buffering and the route, because a flop-driven output arrives 259 to
#     357 ps after the edge once the tree is in. A capturing neighbour gets a
#     quarter for the route and its setup.
#   logic: the neighbour has logic between its flop and the port, so the
#     cycle is split in half
#   tree: a flop of the neighbour drives many units across the die through
#     a buffer tree, which is given half the cycle
#   reset: the core reset synchronizer's output through the top's reset
#     tree, which reaches only the two flops of each unit's reset stage
#   pin: the top's own third of the cycle at the chip pin plus a tenth for
#     the route between the pin and the unit
#   late: the driver forms the signal by logic in the cycle and the receiver
#     takes it straight into a flop, so the driver gets two thirds of the
#     cycle, the route the wire allowance and the receiver the rest
#   pin hold: the top's own minimum delay at the core clock's chip pins
#   hold: the fastest neighbour flop switches no sooner than 20 ps after the
#     edge at the fast corner, and a neighbour's flop needs 20 ps of hold and
#     clock skew after the edge
set from_register [expr {round($core_period / 3.0)}]
set from_logic [expr {round($core_period * 0.5)}]
set from_tree [expr {round($core_period * 0.5)}]
set from_reset $from_tree
set to_register [expr {round($core_period * 0.25)}]
set to_logic [expr {round($core_period * 0.5)}]
set pin_route [expr {round($core_period * 0.1)}]
set from_pin [expr {round($core_period / 3.0) + $pin_route}]
set to_pin [expr {round($core_period / 3.0) + $pin_route}]
set input_hold 20
set output_hold -20
set pin_hold 50

# Route between two neighbouring units, which the budget check between units
# leaves free after the driver's arrival. It is about 150 um of repeated wire
# at the 1.1 ps/um that the buffer manager's input paths showed at WC.
set unit_wire_allowance [expr {round($core_period * 0.1)}]

# Late class, split as the driver's two thirds, the wire allowance and what
# is left for the receiver's flop
set late_driver [expr {round($core_period * 2.0 / 3.0)}]
set to_late [expr {$core_period - $late_driver}]
set from_late [expr {$late_driver + $unit_wire_allowance}]

# Create the core clock and the top's clocks that the port budgets count
# from. The top clocks are virtual, so their insertion delay must be a source
# latency, because any other latency of a virtual clock is dropped once the
# tree is built. Until the unit's own tree is built its flops sit at the same
# delay, and the tree hook moves them there afterwards.
#
# A clock has one latency for every corner, and the tree is about 40% faster
# at BC. Output hold is therefore timed against clk_top_hold, which the tree
# hook places where the unit's flops sit at BC. Every other check counts from
# clk_top, at the WC figure.
proc create_core_clocks {} {
  global core_period clock_insertion_wc
  create_clock -name clk -period $core_period [get_ports clk]
  create_clock -name clk_top -period $core_period
  create_clock -name clk_top_hold -period $core_period
  set_clock_latency -source $clock_insertion_wc [get_clocks {clk_top clk_top_hold}]
  set_clock_latency $clock_insertion_wc [get_clocks clk]
}

proc constrain_inputs {ports max min {clock clk_top}} {
  set_input_delay -clock $clock -max $max [get_ports $ports]
  set_input_delay -clock $clock -min $min [get_ports $ports]
}

proc constrain_outputs {ports max min {clock clk_top}} {
  set min_clock [expr {$clock eq "clk_top" ? "clk_top_hold" : $clock}]
  set_output_delay -clock $clock -max $max [get_ports $ports]
  set_output_delay -clock $min_clock -min -add_delay $min [get_ports $ports]
}

# Time the reset port as the reset class, into the reset stage only
proc constrain_reset {port} {
  global from_reset input_hold
  constrain_inputs $port $from_reset $input_hold
}
