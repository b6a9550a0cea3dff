# Block placement of lm_top

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Margins
# Blocks are snapped to 1.728 um across and 8.64 um up, the least steps that keep their pins on
# the tracks of M2 to M7 and their edges on the sites and rows of the top.
set edge_margin 20.0
set channel 30.0
set step_x 1.728
set step_y 8.64

proc lm_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

proc lm_master_size { master_name } {
  set master [[ord::get_db] findMaster $master_name]
  if { $master eq "NULL" || ![$master isBlock] } {
    error "top_place: no abstract of $master_name"
  }
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr { [$master getWidth] / double($dbu) }] \
    [expr { [$master getHeight] / double($dbu) }]]
}

proc lm_inst_of { master_name } {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] getName] eq $master_name } {
      lappend found $inst
    }
  }
  return $found
}

# A unit is placed from its abstract, with its lower left corner at x, y, and keeps R0. Mirrored,
# its pins would leave the tracks, whose offsets are not symmetric in the block.
proc lm_place_unit { master_name x y } {
  lm_master_size $master_name
  set insts [lm_inst_of $master_name]
  if { [llength $insts] != 1 } {
    error "top_place: expected one instance of $master_name, found [llength $insts]"
  }
  set x [lm_snap $x 1.728]
  set y [lm_snap $y 8.64]
  set inst [lindex $insts 0]
  place_inst -name [$inst getName] -location [list $x $y] -orientation R0 -status FIRM
  puts [format "top_place: %s at %.3f %.3f" [$inst getName] $x $y]
  return [list $x $y]
}

# Units only
# A unit synthesized into the top would bring its cells and RAMs, which the floorplan has no room
# for, so any macro other than a unit stops the layout.
set units {lm_wstore lm_wbuild lm_array lm_ingress lm_egress lm_dma lm_seq lm_regs_jobq lm_gram
  lm_chol}
foreach inst [$block getInsts] {
  set master_name [[$inst getMaster] getName]
  if { [[$inst getMaster] isBlock] && $master_name ni $units } {
    error "top_place: [$inst getName] ($master_name) is not a unit"
  }
}

# Sizes
foreach {key master_name} {
  store lm_wstore build lm_wbuild array lm_array ingress lm_ingress egress lm_egress
  dma lm_dma seq lm_seq regs lm_regs_jobq gram lm_gram chol lm_chol
} {
  lassign [lm_master_size $master_name] width($key) height($key)
}

# Array column and its neighbours
# The column's input end is its lower edge. The weight build stands centred below it, the store to
# the left and the ingress to the right of its input stage, and the egress above its output end.
set x0 [lm_snap $edge_margin $step_x]
set y0 [lm_snap $edge_margin $step_y]
lm_place_unit lm_wstore $x0 $y0

set array_x [expr { $x0 + $width(store) + $channel + max(0.0, ($width(build) - $width(array)) / 2) }]
set build_x [expr { $array_x + ($width(array) - $width(build)) / 2 }]
lassign [lm_place_unit lm_wbuild $build_x $y0] build_x build_y
set array_y [expr { $build_y + $height(build) + $channel }]
lassign [lm_place_unit lm_array $array_x $array_y] array_x array_y
set array_right [expr { $array_x + $width(array) }]
set array_top [expr { $array_y + $height(array) }]

lm_place_unit lm_ingress [expr { $array_right + $channel }] $array_y
lm_place_unit lm_egress [expr { $array_x + ($width(array) - $width(egress)) / 2 }] \
  [expr { $array_top + $channel }]

# Job control and the weight path above the store
# DMA and sequencer stand at the left with the registers above them, then gram and chol, whose
# inverses face the array's side.
set y1 [expr { $y0 + $height(store) + $channel }]
set x $x0
lm_place_unit lm_dma $x $y1
lm_place_unit lm_seq [expr { $x + $width(dma) + $channel }] $y1
lm_place_unit lm_regs_jobq $x [expr { $y1 + max($height(dma), $height(seq)) + $channel }]
set x [expr { $x + max($width(regs), $width(dma) + $channel + $width(seq)) + $channel }]
lm_place_unit lm_gram $x $y1
set x [expr { $x + $width(gram) + $channel }]
lm_place_unit lm_chol $x $y1
if { $x + $width(chol) + $channel > $array_x } {
  error "top_place: lm_chol runs into the array column"
}

# Every block must lie inside the core, and the log gives how far they reach
set core [$block getCoreArea]
set reach_x 0
set reach_y 0
set outside {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set reach_x [expr { max($reach_x, [$box xMax]) }]
  set reach_y [expr { max($reach_y, [$box yMax]) }]
  if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
       || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
    lappend outside [$inst getName]
  }
}
puts [format "top_place: blocks reach %.3f %.3f" [expr { $reach_x / double($dbu) }] \
  [expr { $reach_y / double($dbu) }]]
if { $outside ne {} } {
  error "top_place: out of the core: $outside"
}
