# =============================================================================
# macro_place.tcl : RAM macros in columns with their pins to the core
# =============================================================================

# Each RAM macro carries all its pins on one edge at a 0.144 um pitch, between
# the ends of its M4 supply straps. With such edges facing each other across
# the halos the router left hundreds of spacing faults at the pins. The macros
# are therefore stacked in columns from the left core edge, turned (MY) so
# that the pins face right, with a channel of standard cells before the next
# column.
#
# On cdm_vit a column whose pin edge lay 0.3 um beside an M5 supply strap of
# the platform's grid (pitch 5.4 um, offset 0.3 um) still left about 800
# faults, while one whose edge lay 0.74 um before a strap routed clean. Every
# pin edge is therefore moved right onto that place of the strap pitch.
set channel_max   16.0
set strap_pitch   5.4
set strap_offset  0.3
set edge_to_strap 0.74
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set left   [expr {$core_left + $halo_x}]
set right  [expr {[$core xMax] / double($dbu) - $halo_x}]
set bottom [expr {[$core yMin] / double($dbu) + $halo_y}]
set top    [expr {[$core yMax] / double($dbu) - $halo_y}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}

# Channel as wide as the core allows for the columns needed, up to channel_max
set widest  0.0
set tallest 0.0
foreach entry $macros {
  set master  [[lindex $entry 1] getMaster]
  set widest  [expr {max($widest, [$master getWidth] / double($dbu))}]
  set tallest [expr {max($tallest, [$master getHeight] / double($dbu))}]
}
set rows    [expr {max(1, int(($top - $bottom + 2 * $halo_y) / ($tallest + 2 * $halo_y)))}]
set columns [expr {max(1, int(ceil(double([llength $macros]) / $rows)))}]
set room    [expr {($right - $left + 2 * $halo_x) / $columns - $widest - 2 * $halo_x - $strap_pitch}]
set channel [expr {min($channel_max, max(0.0, $room))}]

# Columns, filled from the bottom. Macros that find no room are left to the
# macro placer.
set x $left
set y $bottom
set column_width 0.0
foreach entry [lsort -dictionary -index 0 $macros] {
  lassign $entry name inst
  set width  [expr {[[$inst getMaster] getWidth] / double($dbu)}]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {$y + $height > $top && $y > $bottom} {
    set x [expr {$x + $column_width + 2 * $halo_x + $channel}]
    set y $bottom
    set column_width 0.0
  }
  set edge  [expr {$x + $width - $core_left - $strap_offset + $edge_to_strap}]
  set shift [expr {$strap_pitch - fmod($edge, $strap_pitch)}]
  if {$shift >= $strap_pitch - 0.001} {
    set shift 0.0
  }
  if {$x + $shift + $width > $right} {
    puts "macro_place: no room left in the columns for $name"
    break
  }
  place_macro -macro_name $name -location [list [expr {$x + $shift}] $y] -orientation MY
  set y [expr {$y + $height + 2 * $halo_y}]
  set column_width [expr {max($column_width, $width + $shift)}]
}
