# RAM macros of a unit in a grid in the middle of its core
# LM_MACRO_COLUMNS macros a row, LM_MACRO_GAP_X and LM_MACRO_GAP_Y um apart, in name order. The
# macro placer would line them up along one edge, where they wall off the pins of that edge.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set columns $::env(LM_MACRO_COLUMNS)
set gap_x $::env(LM_MACRO_GAP_X)
set gap_y $::env(LM_MACRO_GAP_Y)
set step_x 1.728
set step_y 8.64

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
if { $macros eq {} } {
  error "macro_grid: no macros"
}
set macros [lsort -dictionary -index 0 $macros]

set width 0.0
set height 0.0
foreach pair $macros {
  set master [[lindex $pair 1] getMaster]
  set width [expr { max($width, [$master getWidth] / double($dbu)) }]
  set height [expr { max($height, [$master getHeight] / double($dbu)) }]
}
set rows [expr { int(ceil([llength $macros] / double($columns))) }]
set pitch_x [expr { $width + $gap_x }]
set pitch_y [expr { $height + $gap_y }]
set core [$block getCoreArea]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]
set core_w [expr { [$core dx] / double($dbu) }]
set core_h [expr { [$core dy] / double($dbu) }]
set grid_w [expr { $columns * $pitch_x - $gap_x }]
set grid_h [expr { $rows * $pitch_y - $gap_y }]
if { $grid_w > $core_w || $grid_h > $core_h } {
  error "macro_grid: a grid of $grid_w by $grid_h um does not fit the core"
}
set x0 [expr { $core_x + ($core_w - $grid_w) / 2 }]
set y0 [expr { $core_y + ($core_h - $grid_h) / 2 }]

set index 0
foreach pair $macros {
  set x [expr { ceil(($x0 + ($index % $columns) * $pitch_x) / $step_x) * $step_x }]
  set y [expr { ceil(($y0 + ($index / $columns) * $pitch_y) / $step_y) * $step_y }]
  place_inst -name [lindex $pair 0] -location [list $x $y] -orientation R0 -status FIRM
  incr index
}
puts "macro_grid: $index macros in $rows rows of $columns"
