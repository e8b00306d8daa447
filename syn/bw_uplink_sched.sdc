# Uplink scheduler constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_core_clocks

# Records, from the slice table's record flops through one select between
# its registered slice and event copies
constrain_inputs {st_us_rec_valid st_us_rec*} $from_register $input_hold

# Record taken, into the slice table's take logic
constrain_outputs us_st_rec_ready $to_logic $output_hold

# Lane starts and the record, into each lane's start logic and record flops
constrain_outputs {us_fmt_start_valid* us_fmt_rec*} $to_logic $output_hold

# Lane idle flags and beats, from the lanes' state and output flops
constrain_inputs {fmt_us_idle* fmt_us_tvalid* fmt_us_tdata* fmt_us_tlast*} $from_register $input_hold

# Lane ready, into the load enable of each lane's output stage
constrain_outputs us_fmt_tready* $to_logic $output_hold

# Uplink beats and the back end's ready and XOFF, at the chip pins
constrain_outputs {up_tdata* up_tvalid* up_tlast*} $to_pin $pin_hold
constrain_inputs {up_tready* up_xoff*} $from_pin $pin_hold

# Last beats taken, into the latency measure's logic in the slice table
constrain_outputs us_st_last_beat* $to_logic $output_hold

# Reset, from the core reset synchronizer into the reset stage
constrain_reset rst_n
