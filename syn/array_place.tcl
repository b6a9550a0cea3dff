# Group placement of lm_array
# The groups stand in two columns, one for each half of the array (groups 0 and 1 on the left, 2
# and 3 on the right), group 0 of each column at the bottom. The right column is mirrored, so both
# columns turn their results and drain words to the middle channel, which holds the gather and
# the output stage, and their operands to the outer channels, which hold the half stages. The
# array's inputs enter on the left edge and reach the right column's half stage through the
# channel below the groups, and its outputs leave on the top edge above the middle channel.
# Positions are snapped to 1.728 um across and 8.64 um up, the least steps that keep the group pins
# on the tracks of M4 to M6 and the group edges on the sites and rows.

set left_channel 120.0
set middle_channel 200.0
set bottom_channel 120.0
set group_gap 8.64
set step_x 1.728
set step_y 8.64

proc array_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

set groups {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getName] ne "lm_array_group" } {
    continue
  }
  if { ![regexp {g_group\\?\[(\d+)\\?\]} [$inst getName] -> index] } {
    error "array_place: cannot tell the group of [$inst getName]"
  }
  lappend groups [list $index $inst]
}
if { [llength $groups] != 4 } {
  error "array_place: expected 4 groups, found [llength $groups]"
}

set master [[lindex $groups 0 1] getMaster]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set group_width [expr { [$master getWidth] / double($dbu) }]
set group_height [expr { [$master getHeight] / double($dbu) }]
set pitch [array_snap [expr { $group_height + $group_gap }] $step_y]
set x0 [array_snap $left_channel $step_x]
set x1 [array_snap [expr { $left_channel + $group_width + $middle_channel }] $step_x]
set y0 [array_snap $bottom_channel $step_y]

foreach group [lsort -integer -index 0 $groups] {
  lassign $group index inst
  set y [expr { $y0 + ($index % 2) * $pitch }]
  if { $index < 2 } {
    place_inst -name [$inst getName] -location [list $x0 $y] -orientation R0 -status FIRM
  } else {
    place_inst -name [$inst getName] -location [list $x1 $y] -orientation MY -status FIRM
  }
  puts "array_place: group $index at [expr { $index < 2 ? $x0 : $x1 }] $y"
}
