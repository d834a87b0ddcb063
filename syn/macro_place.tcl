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
#
# The strap pitch is 112.5 M5 tracks, so the edges of alternate straps lie
# half a track apart. On cdm_eqm only the columns whose edge lay a whole
# number of 10.8 um from the first strap routed clean, and that unit places
# its edges on the double pitch (MACRO_EDGE_PITCH).
set channel_max   16.0
set channel_step  0.2
set strap_pitch   5.4
set strap_offset  0.3
set edge_to_strap 0.74
set edge_pitch    $strap_pitch
if {[info exists ::env(MACRO_CHANNEL_MAX)]} {
  set channel_max $::env(MACRO_CHANNEL_MAX)
}
if {[info exists ::env(MACRO_EDGE_PITCH)]} {
  set edge_pitch $::env(MACRO_EDGE_PITCH)
}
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

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------
# Stacks the macros in columns from the bottom, with the given channel between
# columns, and returns the macros that find no room. Only a macro that is
# placed is moved.
proc stack_columns {macros channel place} {
  global left right bottom top halo_x halo_y dbu core_left
  global edge_pitch strap_offset edge_to_strap
  set x $left
  set y $bottom
  set column_width 0.0
  set left_over {}
  foreach entry $macros {
    lassign $entry name inst
    if {[llength $left_over] > 0} {
      lappend left_over $name
      continue
    }
    set width  [expr {[[$inst getMaster] getWidth] / double($dbu)}]
    set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
    if {$y + $height > $top && $y > $bottom} {
      set x [expr {$x + $column_width + 2 * $halo_x + $channel}]
      set y $bottom
      set column_width 0.0
    }
    set edge  [expr {$x + $width - $core_left - $strap_offset + $edge_to_strap}]
    set shift [expr {$edge_pitch - fmod($edge, $edge_pitch)}]
    if {$shift >= $edge_pitch - 0.001} {
      set shift 0.0
    }
    if {$x + $shift + $width > $right} {
      lappend left_over $name
      continue
    }
    if {$place} {
      place_macro -macro_name $name -location [list [expr {$x + $shift}] $y] -orientation MY
    }
    set y [expr {$y + $height + 2 * $halo_y}]
    set column_width [expr {max($column_width, $width + $shift)}]
  }
  return $left_over
}

# Widest channel up to channel_max with which every macro finds room. Units
# with macros of two heights need the trial, because an estimate from the
# tallest macro alone gives far too many columns.
set macros  [lsort -dictionary -index 0 $macros]
set channel $channel_max
while {$channel > 0.0 && [llength [stack_columns $macros $channel 0]] > 0} {
  set channel [expr {max(0.0, $channel - $channel_step)}]
}

foreach name [stack_columns $macros $channel 1] {
  puts "macro_place: no room left in the columns for $name"
}
