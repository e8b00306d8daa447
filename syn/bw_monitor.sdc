# Monitor constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Register request, from the configuration unit's request flops
constrain_inputs {cfg_mon_req_valid cfg_mon_req*} $from_register $input_hold

# Commit and drain interrupt causes (irq_*_q)
constrain_inputs cfg_mon_irq_events* $from_register $input_hold

# Receiver counters and events (counters_q, events_s5)
constrain_inputs {rx_mon_counters* rx_mon_events*} $from_register $input_hold

# Router, page assembly, formatter and buffer manager flops
constrain_inputs {rtr_mon_valid* rtr_mon_event* pa_mon_valid* pa_mon_event*} $from_register $input_hold
constrain_inputs {fmt_mon_trunc_valid* fmt_mon_trunc*} $from_register $input_hold
constrain_inputs bm_mon_ecc* $from_register $input_hold

# Page count, which crosses the buffer manager's die from its count flops and
# goes through the statistics logic here, so the logic class
constrain_inputs bm_mon_occupancy* $from_logic $input_hold

# Slice table latency, watermark timeouts and admission events, all flops
constrain_inputs {st_mon_latency_valid st_mon_latency_ticks* wm_mon_timeout* adm_mon_events*} $from_register $input_hold

# Trigger events, formed by logic in the matcher and taken straight into
# the first flops (trig_events_s1), so the late class
constrain_inputs trig_mon_events* $from_late $input_hold

# Tick, decoded in the time base
constrain_inputs tbase_mon_tick $from_logic $input_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n

# Register response, into the configuration unit's rsp_q and rsp_valid_q
constrain_outputs {mon_cfg_rsp_valid mon_cfg_rsp*} $to_register $output_hold

# The interrupt goes to a synchronizer on pclk at the top. It is kept to a
# flop's budget against clk, so the crossing starts from a clean edge.
constrain_outputs mon_irq $to_register $output_hold
