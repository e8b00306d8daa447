# Unit clock tree against the top's insertion delay

source [file join $::env(UNIT_SDC_DIR) port_budgets.tcl]

# Measure the unit's own tree from its clock pin
set_propagated_clock [get_clocks clk]
set sinks [get_pins -quiet [all_registers -clock_pins -clock clk]]
if {[llength $sinks] == 0} {
  error "clock_tree_latency: no register clock pin on clk"
}
set late 0.0
set early 0.0
# Take the rising edge only, because the flops capture on it and the falling
# edge arrives half a period later
foreach pin $sinks {
  set late [expr {$late + [get_property $pin arrival_max_rise]}]
  set early [expr {$early + [get_property $pin arrival_min_rise]}]
}
set tree_wc [expr {$late / [llength $sinks]}]
set tree_bc [expr {$early / [llength $sinks]}]

# Move the flops to the top's insertion delay at WC. The top's tree ahead of
# the unit's clock pin makes up what the unit's own tree lacks, so a negative
# figure means that this unit's tree is longer than the top allows for.
set source [expr {$clock_insertion_wc - $tree_wc}]
set_clock_latency -source $source [get_clocks clk]
puts [format "clock_tree_latency: %d sinks, own tree %.1f ps at WC and %.1f ps at BC, top tree ahead %.1f ps" \
    [llength $sinks] $tree_wc $tree_bc $source]

# Time output hold from where the flops sit at BC
set hold_latency [expr {$source + $tree_bc}]
set_clock_latency -source $hold_latency [get_clocks clk_top_hold]
puts [format "clock_tree_latency: output hold counts from %.1f ps" $hold_latency]
