# Buffer manager pin placement

# Find the gap between the two banks of a row from the macros themselves
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set bank_right {}
set bank_left {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.u_(data|desc)_ram} [$inst getName] -> bank]} {
    continue
  }
  set box [$inst getBBox]
  if {$bank % 2 == 0} {
    lappend bank_right [expr {[$box xMax] / double($dbu)}]
  } else {
    lappend bank_left [expr {[$box xMin] / double($dbu)}]
  }
}
if {[llength $bank_right] == 0 || [llength $bank_left] == 0} {
  error "bw_buffer_mgr_pins: bank macros not found"
}
set halo 4.0
set gap_left [expr {[tcl::mathfunc::max {*}$bank_right] + $halo}]
set gap_right [expr {[tcl::mathfunc::min {*}$bank_left] - $halo}]
if {$gap_right - $gap_left < 100.0} {
  error "bw_buffer_mgr_pins: the gap between the banks is only [expr {$gap_right - $gap_left}] um"
}

# Sort the pins by the neighbour they meet. Page assembly, the slice table,
# the configuration unit and lanes 0 and 1 take the bottom gap, and lanes 2
# and 3, the chain reports and the monitor the top gap, which splits the
# pins about evenly.
set lanes 4
set lane_width [dict create]
foreach term [$block getBTerms] {
  if {[regexp {^(fmt_bm_\w+|bm_fmt_\w+)\[(\d+)\]$} [$term getName] -> bus bit]} {
    if {![dict exists $lane_width $bus] || [dict get $lane_width $bus] <= $bit} {
      dict set lane_width $bus [expr {$bit + 1}]
    }
  }
}
set bottom {}
set top {}
foreach term [$block getBTerms] {
  if {[$term getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$term getName]
  if {[regexp {^(fmt_bm_\w+|bm_fmt_\w+)(?:\[(\d+)\])?$} $name -> bus bit]} {
    if {$bit eq ""} {
      error "bw_buffer_mgr_pins: lane port $name has no bit index"
    }
    set width [expr {[dict get $lane_width $bus] / $lanes}]
    if {$bit / max(1, $width) < $lanes / 2} {
      lappend bottom $name
    } else {
      lappend top $name
    }
  } elseif {[regexp {^(clk|rst_n|pa_bm_\w+|bm_pa_\w+|st_bm_\w+|bm_st_\w+|cfg_bm_\w+)(\[\d+\])?$} $name]} {
    lappend bottom $name
  } elseif {[regexp {^(bm_chain_final\w*|bm_mon_\w+)(\[\d+\])?$} $name]} {
    lappend top $name
  } else {
    error "bw_buffer_mgr_pins: no edge for pin $name"
  }
}

# Keep the pins to the gaps
set region [format "%.3f-%.3f" $gap_left $gap_right]
set_io_pin_constraint -pin_names $bottom -region bottom:$region
set_io_pin_constraint -pin_names $top -region top:$region
puts "bw_buffer_mgr_pins: [llength $bottom] pins on the bottom and [llength $top] on the top, between $gap_left and $gap_right um"
