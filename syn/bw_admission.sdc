# Admission control constraints, ASAP7 units (ps)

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

# Buffer manager page count (used_q)
constrain_inputs bm_adm_used* $from_register $input_hold

# Slice table flops (cur_set_q, next_dropped_q)
constrain_inputs {st_adm_set* st_adm_drop_ahead} $from_register $input_hold

# Slice table decodes of its run state, slot count and close flops
constrain_inputs {st_adm_active st_adm_free_slots* st_adm_drainable st_adm_truncated st_adm_forced} $from_logic $input_hold

# Router and watermark flops (waiting_q, dead_q, passed_s2)
constrain_inputs {rtr_adm_waiting* wm_adm_dead* wm_adm_passed*} $from_register $input_hold

# Receiver buffer fill levels (level_q in each receiver)
constrain_inputs rx_adm_level* $from_register $input_hold

# Reset, from the core reset synchronizer
constrain_inputs rst_n $from_tree $input_hold

# Overload and forced close, decoded by the slice table before its flops
constrain_outputs {adm_st_overload adm_st_force} $to_logic $output_hold

# Status, through the configuration read multiplexer into rsp_q
constrain_outputs {adm_cfg_overload adm_cfg_hold*} $to_logic $output_hold

# Events, into the monitor's first flops (adm_events_s1)
constrain_outputs adm_mon_events* $to_register $output_hold

# Hold, to the chip pins
constrain_outputs fe_hold* $to_pin 50
