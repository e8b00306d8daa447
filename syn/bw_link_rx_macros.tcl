# Link receiver macro placement

# The buffer's register file has every pin on its left edge, on M4. Place it
# against the right edge of the core, halfway up, so that the pins face the
# logic and no row is cut into pieces on both sides of it. The halo keeps it
# off the core edge.
set halo 2.0

# The pins are 24 nm squares at the very edge of the macro, and the macro's
# wide M4 power stripes start 24 nm inside them. Place the macro 12 nm past a
# multiple of the M4 and M5 track pitch (48 nm), so that its left edge lies
# on an M5 track and every pin centre on an M4 track. The router lands its
# vias on that edge track, and their pads end 25 nm short of the stripes.
# With an M5 track through the pin centres, or 12 nm inside them, the pads
# reached the stripes and left spacing faults and shorts at the pins.
set track_pitch 0.048
set track_offset 0.012

# Take the core outline
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

proc snap_down {value pitch offset} {
  return [expr {floor(($value - $offset) / $pitch + 1e-6) * $pitch + $offset}]
}

# Place the one macro
set placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set x [snap_down [expr {$core_right - $halo - $width}] $track_pitch $track_offset]
  set y [snap_down [expr {($core_bottom + $core_top - $height) / 2.0}] $track_pitch 0.0]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
  incr placed
}

# Stop unless exactly one macro was found
if {$placed != 1} {
  error "bw_link_rx_macros: expected one macro, found $placed"
}
puts "bw_link_rx_macros: placed the buffer macro at $x $y"
