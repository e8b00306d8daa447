# Unit clock tree against the top's insertion delay

source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]
source [file join $::env(UNIT_SDC_DIR) clock_arrival.tcl]

# Measure the unit's own tree from its clock pin
lassign [mean_clock_arrival clk clock_tree_latency] sink_count tree_wc tree_bc

# Move the flops to the top's insertion delay at WC. The top's tree ahead of
# the unit's clock pin makes up what the unit's own tree lacks, so a negative
# figure means that this unit's tree is longer than the top allows for.
set source [expr {$clock_insertion_wc - $tree_wc}]
set_clock_latency -source $source [get_clocks clk]
puts [format "clock_tree_latency: %d sinks, own tree %.1f ps at WC and %.1f ps at BC, top tree ahead %.1f ps" \
    $sink_count $tree_wc $tree_bc $source]

# Time output hold from where the flops sit at BC
set hold_latency [expr {$source + $tree_bc}]
set_clock_latency -source $hold_latency [get_clocks clk_top_hold]
puts [format "clock_tree_latency: output hold counts from %.1f ps" $hold_latency]
