# Buffer manager constraints, ASAP7 units (ps)

# Load the shared budgets. The flow runs a copy of this file from its own
# results folder, so it names the folder of the budgets in UNIT_SDC_DIR.
if {[info exists ::env(UNIT_SDC_DIR)]} {
  source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
} else {
  source [file join [file dirname [info script]] port_budgets.tcl]
}

create_clock -name clk -period $core_period [get_ports clk]

# Neighbour clocks. The top clocks every unit from one balanced tree, so a
# neighbour's flop switches as late as this unit's own, and the budgets count
# from virtual clocks that carry the tree's insertion delay. The figures are
# the clock arrivals at the flops of this unit's previous routed layout after
# extraction (759 to 857 ps at WC, 457 to 522 ps at BC).
set tree_wc_early 759
set tree_wc_late 857
set tree_bc_early 457
set tree_bc_late 522
create_clock -name clk_neighbour_wc -period $core_period
create_clock -name clk_neighbour_bc -period $core_period
set_clock_latency -source -early $tree_wc_early [get_clocks clk_neighbour_wc]
set_clock_latency -source -late $tree_wc_late [get_clocks clk_neighbour_wc]
set_clock_latency -source -early $tree_bc_early [get_clocks clk_neighbour_bc]
set_clock_latency -source -late $tree_bc_late [get_clocks clk_neighbour_bc]

# A virtual clock has one latency for every corner, and the BC tree is 300 ps
# faster. Output hold is therefore timed on the BC figures, and every other
# check on the WC figures, which leaves input hold and output setup at BC
# looser than the top and their WC checks as the real ones.
proc constrain_neighbour_inputs {ports max min} {
  constrain_inputs $ports $max $min clk_neighbour_wc
}

proc constrain_neighbour_outputs {ports max min} {
  set_output_delay -clock clk_neighbour_wc -max -add_delay $max [get_ports $ports]
  set_output_delay -clock clk_neighbour_bc -min -add_delay $min [get_ports $ports]
}

# Before the tree is built, the flops take the middle of the WC range
set_clock_latency [expr {($tree_wc_early + $tree_wc_late) / 2}] [get_clocks clk]

# Page takes, from page assembly's lane take logic
constrain_neighbour_inputs pa_bm_page_take* $from_logic $input_hold

# Ordered writes. The valid is one compare on the write queue's count flop,
# and the entry is read through the queue's index multiplexer.
constrain_neighbour_inputs pa_bm_wr* $from_logic $input_hold
constrain_neighbour_inputs pa_bm_wr_valid $from_register $input_hold

# Releases, from the slice table's flops (rel_valid_q, rel_q)
constrain_neighbour_inputs {st_bm_rel_valid st_bm_rel*} $from_register $input_hold

# Restart, from the configuration flop (restart_q)
constrain_neighbour_inputs cfg_bm_restart $from_register $input_hold

# Lane reads, from each lane's request flops
constrain_neighbour_inputs {fmt_bm_req_valid* fmt_bm_req*} $from_register $input_hold

# Reset, from the core reset synchronizer
constrain_neighbour_inputs rst_n $from_tree $input_hold

# Ready queue and write ready, into page assembly's take and write logic
constrain_neighbour_outputs {bm_pa_page_valid* bm_pa_page* bm_pa_wr_ready} $to_logic $output_hold

# Flush, release and chain reports, compared with slot and link numbers in
# the slice table and the lanes
constrain_neighbour_outputs {bm_st_flush_valid bm_st_flush_slot* bm_st_rel_ready bm_st_rel_done_valid bm_st_rel_done_slot*} $to_logic $output_hold
constrain_neighbour_outputs {bm_chain_final_valid bm_chain_final*} $to_logic $output_hold

# Lane grants and responses, into each lane's request and walk logic
constrain_neighbour_outputs {bm_fmt_req_ready* bm_fmt_rsp_valid* bm_fmt_rsp*} $to_logic $output_hold

# Occupancy, compared with thresholds in admission control, the monitor and
# the configuration unit, and error events, into the monitor's counters
constrain_neighbour_outputs {bm_mon_occupancy* bm_mon_ecc*} $to_logic $output_hold
