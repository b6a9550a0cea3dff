# Group placement of lm_array
# The four groups abut along their long edges, so the output pins on one edge of a group touch the
# input pins on the facing edge of the next (syn/column_pins.tcl). In a column, group 0 stands at
# the bottom, the channel below it holds the input stage and the one above group 3 the output
# stage, and the left channel takes the clock, the reset and the group ties.

set left_channel $::env(LM_ARRAY_LEFT)
set bottom_channel $::env(LM_ARRAY_BOTTOM)
set step_x 1.728
set step_y 8.64

proc array_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set groups {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "lm_array_group" } {
    continue
  }
  if { ![regexp {(\d+)\\?\]?[^0-9]*$} [$inst getName] -> index] } {
    error "array_place: cannot tell the group of [$inst getName]"
  }
  lappend groups [list $index $inst]
}
if { [lsort -integer [lsearch -all -inline -index 0 -subindices $groups *]] ne {0 1 2 3} } {
  error "array_place: expected groups 0 to 3, found [lsearch -all -inline -index 0 -subindices $groups *]"
}

# The groups stand in a column (LM_ARRAY_AXIS column, group 0 at the bottom) or in a row (row,
# group 0 at the left). A group must be a whole number of steps long along the axis, or the next
# one would leave the rows or the tracks.
set axis column
if { [info exists ::env(LM_ARRAY_AXIS)] } {
  set axis $::env(LM_ARRAY_AXIS)
}
set master [[lindex $groups 0 1] getMaster]
if { $axis eq "column" } {
  set length [expr { [$master getHeight] / double($dbu) }]
  set step $step_y
} elseif { $axis eq "row" } {
  set length [expr { [$master getWidth] / double($dbu) }]
  set step $step_x
} else {
  error "array_place: LM_ARRAY_AXIS must be column or row"
}
if { abs([array_snap $length $step] - $length) > 1e-3 } {
  error "array_place: the group is $length um long along the $axis, not a multiple of $step um"
}

set x0 [array_snap $left_channel $step_x]
set y0 [array_snap $bottom_channel $step_y]
foreach group [lsort -integer -index 0 $groups] {
  lassign $group index inst
  if { $axis eq "column" } {
    set x $x0
    set y [expr { $y0 + $index * $length }]
  } else {
    set x [expr { $x0 + $index * $length }]
    set y $y0
  }
  place_inst -name [$inst getName] -location [list $x $y] -orientation R0 -status FIRM
  puts [format "array_place: group %d at %.3f %.3f" $index $x $y]
}

# Every group must lie inside the core
set core [$block getCoreArea]
foreach group $groups {
  set box [[lindex $group 1] getBBox]
  if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
       || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
    error "array_place: group [lindex $group 0] lies outside the core"
  }
}
