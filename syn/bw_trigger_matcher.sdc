# Trigger matcher constraints, ASAP7 units (ps)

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

# Extended triggers, from the local time unit's flops (trig_valid_s3)
constrain_inputs {tbase_trig_valid tbase_trig_time* tbase_trig_negative} $from_register $input_hold

# Local time, from local_time_q through the tree that reaches every receiver
constrain_inputs tbase_local_time* $from_tree $input_hold

# Trigger latency register (trigger_latency_q)
constrain_inputs cfg_trig_latency* $from_register $input_hold

# Slice table flops (release_id_q and the look-up result)
constrain_inputs {st_trig_keep_id* st_trig_look*} $from_register $input_hold

# Slice table decodes of its run state and its event load
constrain_inputs {st_trig_start st_trig_running st_trig_ev_ready} $from_logic $input_hold

# Reset, from the core reset synchronizer
constrain_inputs rst_n $from_tree $input_hold

# Look-up slice, event and trigger floor, each subtracted, compared or
# decoded by the slice table before a flop
constrain_outputs {trig_st_look_id* trig_st_ev_valid trig_st_ev* trig_st_floor*} $to_logic $output_hold

# Events, into the monitor's first flops (trig_events_s1)
constrain_outputs trig_mon_events* $to_register $output_hold
