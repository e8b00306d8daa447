# Buffer manager flop placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Put one cell at a point in um. Detailed placement then legalizes it there.
# The flow sources this file inside a procedure, so nothing here is global.
proc move_cell {inst x y} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus PLACED
}

# Gather the bank macros and the flops to place
set bank_macros [dict create]
set bank_reset [dict create]
set head_flops {}
set ecc_flops {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {[[$inst getMaster] isBlock]} {
    if {[regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.u_(data|desc)_ram} $name -> bank]} {
      dict lappend bank_macros $bank $inst
    }
  } elseif {[regexp {g_bank\\?\[(\d+)\\?\]\.u_reset_bank\.} $name -> bank]} {
    dict lappend bank_reset $bank $inst
  } elseif {[regexp {^u_free\.head_(page|valid)_q\\?\[} $name]} {
    lappend head_flops $inst
  } elseif {[regexp {^ecc_q\\?\[} $name]} {
    lappend ecc_flops $inst
  }
}
if {[dict size $bank_macros] == 0 || [dict size $bank_reset] != [dict size $bank_macros]} {
  error "bw_buffer_mgr_place: found reset stages for banks [dict keys $bank_reset] and macros for banks [dict keys $bank_macros]"
}
if {[llength $head_flops] == 0} {
  error "bw_buffer_mgr_place: no ready queue head flop found"
}
if {[llength $ecc_flops] == 0} {
  error "bw_buffer_mgr_place: no ECC event flop found"
}
set core [$block getCoreArea]
set core_middle [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]

# Place each bank's reset stage in the channel nearest the middle of its
# bank, at the end that faces the band, between the bank's decode in the
# channels and its arbiter in the band
dict for {bank macros} $bank_macros {
  set edges {}
  set bottom {}
  set top {}
  foreach macro $macros {
    set box [$macro getBBox]
    lappend edges [list [expr {[$box xMin] / double($dbu)}] [expr {[$box xMax] / double($dbu)}]]
    lappend bottom [expr {[$box yMin] / double($dbu)}]
    lappend top [expr {[$box yMax] / double($dbu)}]
  }
  set edges [lsort -real -index 0 $edges]
  set bank_left [lindex $edges 0 0]
  set bank_right [lindex $edges end 1]
  set bank_middle [expr {($bank_left + $bank_right) / 2.0}]
  set best {}
  for {set i 0} {$i < [llength $edges] - 1} {incr i} {
    set left [lindex $edges $i 1]
    set right [lindex $edges [expr {$i + 1}] 0]
    if {$right - $left < 10.0} {
      continue
    }
    set centre [expr {($left + $right) / 2.0}]
    if {$best eq "" || abs($centre - $bank_middle) < abs($best - $bank_middle)} {
      set best $centre
    }
  }
  if {$best eq ""} {
    error "bw_buffer_mgr_place: no channel found in bank $bank"
  }
  set row_bottom [tcl::mathfunc::min {*}$bottom]
  set row_top [tcl::mathfunc::max {*}$top]
  if {$row_top < $core_middle} {
    set y [expr {$row_top - 10.0}]
  } else {
    set y [expr {$row_bottom + 10.0}]
  }
  foreach inst [dict get $bank_reset $bank] {
    move_cell $inst $best $y
  }
  puts [format "bw_buffer_mgr_place: bank %d reset stage at %.1f, %.1f um" $bank $best $y]
}

# Find the centre of the pins whose names match, moved 5 um into the core
proc pin_centre {pattern} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set core_middle [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
  set pins_x 0.0
  set pins_y 0.0
  set pins 0
  foreach term [$block getBTerms] {
    if {![regexp $pattern [$term getName]]} {
      continue
    }
    set box [$term getBBox]
    set pins_x [expr {$pins_x + ([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
    set pins_y [expr {$pins_y + ([$box yMin] + [$box yMax]) / 2.0 / $dbu}]
    incr pins
  }
  if {$pins == 0} {
    error "bw_buffer_mgr_place: no pin matches $pattern"
  }
  set x [expr {$pins_x / $pins}]
  set y [expr {$pins_y / $pins}]
  return [list $x [expr {$y < $core_middle ? $y + 5.0 : $y - 5.0}]]
}

# Follow a cell's output through buffers and inverters that drive nothing else
proc output_chain {inst} {
  set chain {}
  while {1} {
    set nets {}
    foreach iterm [$inst getITerms] {
      if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} {
        lappend nets [$iterm getNet]
      }
    }
    if {[llength $nets] != 1} {
      break
    }
    set net [lindex $nets 0]
    set sinks {}
    foreach iterm [$net getITerms] {
      if {[$iterm isInputSignal]} {
        lappend sinks [$iterm getInst]
      }
    }
    if {[llength $sinks] != 1 || [llength [$net getBTerms]] != 0} {
      break
    }
    set inst [lindex $sinks 0]
    if {![regexp {^(INV|BUF)} [[$inst getMaster] getName]]} {
      break
    }
    lappend chain $inst
  }
  return $chain
}

# Place the ready queue head flops next to page assembly's pins, because the
# take from page assembly selects their next state in the same cycle. Their
# output inverters and port buffers go with them. Left where global placement
# put them, beside the flops' first place in the band, they stretched each
# output into a 250 um loop up the band and back to its pin.
lassign [pin_centre {^(bm_pa_page\w*|pa_bm_page_take)(\[\d+\])?$}] x y
set chain_cells 0
foreach inst $head_flops {
  move_cell $inst $x $y
  foreach cell [output_chain $inst] {
    move_cell $cell $x $y
    incr chain_cells
  }
}
puts [format "bw_buffer_mgr_place: %d ready queue head flops and %d cells behind them at %.1f, %.1f um" \
    [llength $head_flops] $chain_cells $x $y]

# Place the ECC event flops next to the monitor's ECC pins, with the inverters
# and port buffers between them and the pins. Nothing else reads these flops,
# and from the band their outputs crossed the 170 um of the top bank row and
# reached the pins with less than the wire allowance to spare.
lassign [pin_centre {^bm_mon_ecc(\[\d+\])?$}] x y
set flops 0
set chain_cells 0
foreach inst $ecc_flops {
  move_cell $inst $x $y
  if {[[$inst getMaster] isSequential]} {
    incr flops
  }
  foreach cell [output_chain $inst] {
    move_cell $cell $x $y
    incr chain_cells
  }
}
puts [format "bw_buffer_mgr_place: %d ECC event flops, their tie cells and %d cells behind them at %.1f, %.1f um" \
    $flops $chain_cells $x $y]
