# Formatter lane constraints, ASAP7 units (ps)

set core_period 1667
create_clock -name clk -period $core_period [get_ports clk]

# Port budgets at the top, the same classes as the other units
set from_register [expr {round($core_period * 0.25)}]
set from_logic [expr {round($core_period * 0.5)}]
set from_tree [expr {round($core_period * 0.5)}]
set to_register [expr {round($core_period * 0.25)}]
set to_logic [expr {round($core_period * 0.5)}]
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

# Lane start, the scheduler's lowest idle lane pick (lane_choice). The record
# is the slice table's record select, passed through the scheduler.
constrain_inputs {us_fmt_start_valid us_fmt_rec*} $from_logic $input_hold

# Idle flag, into the scheduler's lane pick and record take logic
constrain_outputs fmt_us_idle $to_logic $output_hold

# Read requests, into the bank arbiters and the chain address adder
constrain_outputs {fmt_bm_req_valid fmt_bm_req*} $to_logic $output_hold

# Request ready, the bank and chain grants of this lane
constrain_inputs bm_fmt_req_ready $from_logic $input_hold

# Read responses, selected among the banks' and chain RAM's s4 flops
constrain_inputs {bm_fmt_rsp_valid bm_fmt_rsp*} $from_logic $input_hold

# Final chains, from the write path flops (chain_final_valid_q)
constrain_inputs {bm_fmt_final_valid bm_fmt_final*} $from_register $input_hold

# Slice done events, from the slot flops (done_valid_q, done_q)
constrain_inputs {st_fmt_done_valid st_fmt_done*} $from_register $input_hold

# Slot lookup, through the slice table's slot multiplexers into its view flops
constrain_outputs fmt_st_view_slot* $to_logic $output_hold
constrain_inputs st_fmt_view* $from_register $input_hold

# Beats, into the uplink slice's take logic and its data select
constrain_outputs {fmt_us_tvalid fmt_us_tdata* fmt_us_tlast} $to_logic $output_hold

# Beat ready, the inverse of the uplink slice's skid flop
constrain_inputs us_fmt_tready $from_register $input_hold

# Lane done, into the slice table's slot cover and reader count logic
constrain_outputs {fmt_st_done_valid fmt_st_done*} $to_logic $output_hold

# Truncation counts, into the monitor's first flops (trunc_valid_s1)
constrain_outputs {fmt_mon_trunc_valid fmt_mon_trunc*} $to_register $output_hold

# Reset, from the core reset synchronizer
constrain_inputs rst_n $from_tree $input_hold
