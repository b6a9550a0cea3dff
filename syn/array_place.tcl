# Row placement of lm_array
# The 16 rows stand in one column, row 0 at the bottom, with the shared operands on their left
# edge and the accumulators and results on their right. The input registers take the channel on
# the left and the drain and result select the channel on the right. Positions are snapped to
# 1.728 um across and 8.64 um up, the least steps that keep the row pins on the tracks of M4 to M6
# and the row edges on the sites and rows.

set left_channel 120.0
set bottom_margin 25.0
set row_gap 4.0
set step_x 1.728
set step_y 8.64

proc array_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

set rows {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getName] ne "lm_array_row" } {
    continue
  }
  if { ![regexp {g_row\\?\[(\d+)\\?\]} [$inst getName] -> index] } {
    error "array_place: cannot tell the row of [$inst getName]"
  }
  lappend rows [list $index $inst]
}
if { [llength $rows] != 16 } {
  error "array_place: expected 16 rows, found [llength $rows]"
}

set master [[lindex $rows 0 1] getMaster]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set row_height [expr { [$master getHeight] / double($dbu) }]
set pitch [array_snap [expr { $row_height + $row_gap }] $step_y]
set x [array_snap $left_channel $step_x]
set y0 [array_snap $bottom_margin $step_y]

foreach row [lsort -integer -index 0 $rows] {
  lassign $row index inst
  set y [expr { $y0 + $index * $pitch }]
  place_inst -name [$inst getName] -location [list $x $y] -orientation R0 -status FIRM
  puts "array_place: row $index at $x $y"
}
