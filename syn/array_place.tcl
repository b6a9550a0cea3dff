# Row placement of lm_array
# The rows stand in two columns of eight, one for each half of the array (rows 0 to 7 on the left,
# 8 to 15 on the right), row 0 of each column at the bottom. Every row has its shared operands on
# its left edge and its accumulators and results on its right, as the half stages expect. The
# channel left of each column takes that half's fan-out stages and the channel right of it the
# gather. The array's inputs enter on the left edge and reach the right column's channel through
# the channel below the columns, and the left column's results reach the outputs on the right edge
# through the channel above them, because the rows block every horizontal layer. Positions are
# snapped to 1.728 um across and 8.64 um up, the least steps that keep the row pins on the tracks
# of M4 to M6 and the row edges on the sites and rows.

set left_channel 140.0
set middle_channel 300.0
set bottom_margin 160.0
set row_gap 4.0
set rows_per_column 8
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
set row_width [expr { [$master getWidth] / double($dbu) }]
set row_height [expr { [$master getHeight] / double($dbu) }]
set pitch [array_snap [expr { $row_height + $row_gap }] $step_y]
set x0 [array_snap $left_channel $step_x]
set x1 [array_snap [expr { $left_channel + $row_width + $middle_channel }] $step_x]
set y0 [array_snap $bottom_margin $step_y]

foreach row [lsort -integer -index 0 $rows] {
  lassign $row index inst
  set column [expr { $index / $rows_per_column }]
  set x [expr { $column == 0 ? $x0 : $x1 }]
  set y [expr { $y0 + ($index % $rows_per_column) * $pitch }]
  place_inst -name [$inst getName] -location [list $x $y] -orientation R0 -status FIRM
  puts "array_place: row $index at $x $y"
}
