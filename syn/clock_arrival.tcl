# Clock arrival at a unit's flops

# Propagate a clock and return the number of register clock pins on it with
# the mean late and early arrival there. Only the rising edge counts, because
# the flops capture on it and the falling edge arrives half a period later.
proc mean_clock_arrival {clock caller} {
  set_propagated_clock [get_clocks $clock]
  set sinks [get_pins -quiet [all_registers -clock_pins -clock $clock]]
  if {[llength $sinks] == 0} {
    error "$caller: no register clock pin on $clock"
  }

  # Sum the arrivals over every sink
  set late 0.0
  set early 0.0
  foreach pin $sinks {
    set late [expr {$late + [get_property $pin arrival_max_rise]}]
    set early [expr {$early + [get_property $pin arrival_min_rise]}]
  }

  set count [llength $sinks]
  return [list $count [expr {$late / $count}] [expr {$early / $count}]]
}
