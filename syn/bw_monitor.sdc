# Monitor constraints, ASAP7 units (ps)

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

# Register request, decoded by the configuration unit from the bridge's flops
constrain_inputs cfg_mon_req_valid $from_logic $input_hold
constrain_inputs cfg_mon_req* $from_register $input_hold

# Commit and drain interrupt causes (irq_*_q)
constrain_inputs cfg_mon_irq_events* $from_register $input_hold

# Receiver counters and events (counters_q, events_s5)
constrain_inputs {rx_mon_counters* rx_mon_events*} $from_register $input_hold

# Router, page assembly, formatter and buffer manager flops
constrain_inputs {rtr_mon_valid* rtr_mon_event* pa_mon_valid* pa_mon_event*} $from_register $input_hold
constrain_inputs {fmt_mon_trunc_valid* fmt_mon_trunc*} $from_register $input_hold
constrain_inputs {bm_mon_occupancy* bm_mon_ecc*} $from_register $input_hold

# Slice table latency, watermark timeouts and admission events, all flops
constrain_inputs {st_mon_latency_valid st_mon_latency_ticks* wm_mon_timeout* adm_mon_events*} $from_register $input_hold

# Trigger events and the tick, decoded in their units
constrain_inputs {trig_mon_events* tbase_mon_tick} $from_logic $input_hold

# Reset, from the core reset synchronizer
constrain_inputs rst_n $from_tree $input_hold

# Register response, into the configuration unit's rsp_q and rsp_valid_q
constrain_outputs {mon_cfg_rsp_valid mon_cfg_rsp*} $to_register $output_hold

# The interrupt goes to a synchronizer on pclk at the top. It is kept to a
# flop's budget against clk, so the crossing starts from a clean edge.
constrain_outputs mon_irq $to_register $output_hold
