# Sign-off figures after extraction

set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_file w]

# Top clocks as the routed tree set them
if {![info exists ::routed_clock_latency]} {
  error "signoff: the top clocks were not set from the routed tree"
}
set top_latency [dict get $::routed_clock_latency clk_top]
foreach {clock latency} $::routed_clock_latency {
  puts $report [format "latency %s %.1f" $clock $latency]
}

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report "slack $check $corner $worst"
  }
}

# Tell whether a net is driven only by cells without inputs (tie cells)
proc driven_by_constant {net} {
  set drivers 0
  foreach iterm [$net getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    incr drivers
    foreach pin [[$iterm getInst] getITerms] {
      if {[$pin isInputSignal]} {
        return 0
      }
    }
  }
  return [expr {$drivers > 0}]
}

# Name every port that lacks a timed path in either direction, unless
# nothing inside reads it
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set term [[ord::get_db_block] findBTerm $name]
  set net [$term getNet]
  if {[get_property $port direction] eq "input" && [llength [$net getITerms]] == 0} {
    puts $report "port unloaded $name"
    continue
  }
  if {[get_property $port direction] eq "output" && [driven_by_constant $net]} {
    puts $report "port constant $name"
    continue
  }
  foreach delay {max min} {
    set slack [get_property $port slack_$delay]
    if {![string is double -strict $slack] || abs($slack) > 1e20} {
      puts $report "port untimed_$delay $name"
    }
  }

  # Give the latest arrival at each output from the top's clock edge, for
  # the budget check between units
  if {[get_property $port direction] eq "output"} {
    set arrival [get_property $port arrival_max]
    if {[string is double -strict $arrival] && abs($arrival) < 1e20} {
      puts $report [format "port arrival %s %.1f" $name [expr {$arrival - $top_latency}]]
    }
  }
}

# Count signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed"
puts $report "nets unrouted $unrouted"

# Cell area against the core
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set cell_area 0.0
set cell_count 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cell_count
}
puts $report [format "area cells %.3f" $cell_area]
puts $report [format "area core %.3f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $report "cells $cell_count"

close $report
puts "signoff: figures written to $report_file"
