# Top clocks from the routed tree

source [file join $::env(UNIT_SDC_DIR) clock_arrival.tcl]

# Take the fillers out so that hold cells find sites, and keep their masters
# for the refill, because the final step clears FILL_CELLS
set fill_masters {}
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] && [$master getName] ni $fill_masters} {
    lappend fill_masters [$master getName]
  }
}
remove_fillers

# Extract the routed wires
set spef_file [file join $::env(RESULTS_DIR) 6_hold_repair.spef]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $spef_file
read_spef $spef_file

# Measure the unit's routed tree at each corner
lassign [mean_clock_arrival clk routed_clock_latency] sink_count arrival_wc arrival_bc

# Put the neighbours' flops where this unit's flops sit after routing. The
# tree hook placed them from the estimate after clock tree synthesis, which
# left output hold at BC about 100 ps off in the buffer manager.
set_clock_latency -source $arrival_wc [get_clocks clk_top]
set_clock_latency -source $arrival_bc [get_clocks clk_top_hold]
set ::routed_clock_latency [list clk_top $arrival_wc clk_top_hold $arrival_bc]
puts [format "routed_clock_latency: %d sinks, clk_top at %.1f ps (WC), clk_top_hold at %.1f ps (BC)" \
    $sink_count $arrival_wc $arrival_bc]

# Repair on the extracted wires, with incremental routing of every touched net
global_route -start_incremental
set worst_setup [worst_slack -max]
puts [format "routed_clock_latency: worst setup slack %.1f ps before repair" $worst_setup]
if {$worst_setup < 0} {
  repair_timing -setup
}

# Keep 10 ps of hold in hand, because the new cells' wires are estimated
# until the final extraction
repair_timing -hold -hold_margin 10
detailed_placement
check_placement
global_route -end_incremental

# Route what the repair changed
set route_args [list -output_drc [file join $::env(REPORTS_DIR) 6_hold_route_drc.rpt] -verbose 1]
if {[info exists ::env(OR_SEED)] && $::env(OR_SEED) ne ""} {
  lappend route_args -or_seed $::env(OR_SEED)
}
detailed_route {*}$route_args

# Fill the rows again
if {[llength $fill_masters] == 0} {
  error "routed_clock_latency: the routed layout holds no filler"
}
filler_placement $fill_masters
check_placement
