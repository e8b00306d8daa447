# Buffer manager macro placement

# Lay each bank out as one row of eight macro pairs. The two macros of a pair
# face each other across a channel that takes their pins and the decode of
# their codewords. Banks 0 and 1 sit along the bottom edge and banks 2 and 3
# along the top, so every bank borders the band in the middle, which holds
# the chain descriptor RAM, the arbiters, the free lists and the lane
# multiplexers. The channels are 20 um wide because shorter row pieces beside
# a macro get no tap cells. The gap between the two banks of a row takes the
# pins and the logic that meets them.
set macro_width 20.33
set macro_height 166.6
set channel 20.0
set pair_gap 4.0
set pair_pitch [expr {2 * $macro_width + $channel + $pair_gap}]
set bank_width [expr {8 * $pair_pitch - $pair_gap}]
set bank_gap 240.05
set edge_gap 2.0

# Take the core outline
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set bank_left [list [expr {$core_left + $edge_gap}] \
    [expr {$core_left + $edge_gap + $bank_width + $bank_gap}]]
set row_bottom [list [expr {$core_bottom + $edge_gap}] \
    [expr {$core_top - $edge_gap - $macro_height}]]

# Give the position of one slot of a bank or of the chain RAM row. Even slots
# are mirrored so that their pins face the channel on their right.
proc slot_place {left slot macro_width channel pair_pitch} {
  set pair [expr {$slot / 2}]
  set x [expr {$left + $pair * $pair_pitch}]
  if {$slot % 2 == 0} {
    return [list $x MY]
  }
  return [list [expr {$x + $macro_width + $channel}] R0]
}

# Flip a bottom row macro upside down. The read and write data pins sit in
# the lower part of the macro, so unflipped they face the die edge, and their
# wires to the gap crowd the strip below the row.
proc flip_vertical {orientation} {
  return [dict get {R0 MX MY R180} $orientation]
}

# Place the bank macros, the descriptor macro in the last slot
set placed 0
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.u_(data|desc)_ram\..*g_column\\?\[(\d+)\\?\]} \
      $name -> bank kind column]} {
    continue
  }
  set slot [expr {$kind eq "desc" ? 15 : $column}]
  lassign [slot_place [lindex $bank_left [expr {$bank % 2}]] $slot \
      $macro_width $channel $pair_pitch] x orientation
  set y [lindex $row_bottom [expr {$bank / 2}]]
  if {$bank < 2} {
    set orientation [flip_vertical $orientation]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr placed
}

# Place the chain descriptor RAM in the middle of the band, one pair per
# row of the tiling
set chain_width 8.36
set chain_height 42.0
set chain_pitch [expr {2 * $chain_width + $channel + $pair_gap}]
set chain_left [expr {$core_left + $edge_gap + $bank_width + $bank_gap / 2.0 \
    - (3 * $chain_pitch - $pair_gap) / 2.0}]
set chain_bottom [expr {([lindex $row_bottom 0] + $macro_height + [lindex $row_bottom 1]) / 2.0 \
    - $chain_height / 2.0}]
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {u_chain_ram\..*g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> row column]} {
    continue
  }
  lassign [slot_place $chain_left [expr {2 * $row + $column}] \
      $chain_width $channel $chain_pitch] x orientation
  place_macro -macro_name $name -location [list $x $chain_bottom] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr placed
}

# Stop if a macro was missed, so the placer never mixes the two
set total [llength [find_macros]]
if {$placed != $total} {
  error "placed $placed of $total macros"
}
puts "bw_buffer_mgr_macros: placed $placed macros"
