# mh_mem macro placement

# Pair the macros of each bank with their pins facing a shared channel, in two
# rows that turn their clock pins towards a middle channel. The clock tree then
# runs along that channel instead of across the whole core.

# Set the pitches
# Step the macros by whole pitches of the platform's M5 power straps (5.4 um),
# starting 3.0 um past a strap pair, because a strap that straddles a macro or
# halo edge loses its vias to the macro power pins.
set strap_pitch 5.4
set strap_phase 3.0
set pair_offset [expr { 6 * $strap_pitch }]
set pair_pitch [expr { 10 * $strap_pitch }]
set middle_channel 20.0

# Collect the macros in name order, so that the four rows of a bank sit side by side
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
set count [llength $macros]
if { $count == 0 || $count % 4 != 0 } {
  error "mh_mem_macros: expected a multiple of four macros, found $count"
}

# Size the two rows
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set pairs [expr { $count / 4 }]
set row_width [expr { ($pairs - 1) * $pair_pitch + $pair_offset + $width }]
set rows_height [expr { 2 * $height + $middle_channel }]

# Centre the rows in the core
set core [$block getCoreArea]
set core_x0 [expr { double([$core xMin]) / $dbu }]
set core_y0 [expr { double([$core yMin]) / $dbu }]
set core_x1 [expr { double([$core xMax]) / $dbu }]
set core_y1 [expr { double([$core yMax]) / $dbu }]
set left [expr { ($core_x0 + $core_x1 - $row_width) / 2 }]
set left [expr { $core_x0 + $strap_phase + floor(($left - $core_x0) / $strap_pitch) * $strap_pitch }]
set bottom [expr { ($core_y0 + $core_y1 - $rows_height) / 2 }]
if { $left < $core_x0 || $bottom < $core_y0 } {
  error [format "mh_mem_macros: rows of %.1f x %.1f um do not fit the core of %.1f x %.1f um" \
    $row_width $rows_height [expr { $core_x1 - $core_x0 }] [expr { $core_y1 - $core_y0 }]]
}
puts [format "mh_mem_macros: %d macros in two rows of %.1f x %.1f um" \
  $count $row_width $rows_height]

# Place the bottom row upright and mirror the top row about its base
set top [expr { $bottom + $height + $middle_channel }]
set index 0
foreach name $macros {
  set pair [expr { ($index / 2) % $pairs }]
  set upper [expr { $index >= 2 * $pairs }]
  set x [expr { $left + $pair * $pair_pitch }]
  if { $index % 2 == 1 } {
    set x [expr { $x + $pair_offset }]
  }
  if { $upper } {
    set y $top
    set orientation [expr { $index % 2 ? "MX" : "R180" }]
  } else {
    set y $bottom
    set orientation [expr { $index % 2 ? "R0" : "MY" }]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr index
}
