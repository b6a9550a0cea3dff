# Group placement of lm_array
# The four groups stand in one column, group 0 at the bottom, and abut along their long edges, so
# the output pins on the top edge of one group touch the input pins on the bottom edge of the next
# (syn/column_pins.tcl). The channel below group 0 holds the input stage and the one above group 3
# the output stage. The left channel takes the clock, the reset, the group ties and the drain
# request on its way up to group 3.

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

# The group must be a whole number of steps high, or the next one would leave its rows
set master [[lindex $groups 0 1] getMaster]
set group_height [expr { [$master getHeight] / double($dbu) }]
if { abs([array_snap $group_height $step_y] - $group_height) > 1e-3 } {
  error "array_place: the group is $group_height um high, not a multiple of $step_y um"
}

set x [array_snap $left_channel $step_x]
set y0 [array_snap $bottom_channel $step_y]
foreach group [lsort -integer -index 0 $groups] {
  lassign $group index inst
  set y [expr { $y0 + $index * $group_height }]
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
