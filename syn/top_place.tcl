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

proc lm_snap_down { value step } {
  return [expr { floor($value / $step + 1e-6) * $step }]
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

# Weight path row
# The Gram and Cholesky blocks stand in the bottom row under the store, lm_chol's right edge under
# the store's right edge, so that their outputs flow right into the weight build.
set x0 [lm_snap $edge_margin $step_x]
set y0 [lm_snap $edge_margin $step_y]
set chol_x [lm_snap_down [expr { $x0 + $width(store) - $width(chol) }] $step_x]
set gram_x [lm_snap_down [expr { $chol_x - $channel - $width(gram) }] $step_x]
if { $gram_x < $x0 } {
  error "top_place: lm_gram runs past the die edge"
}
lm_place_unit lm_gram $gram_x $y0
lm_place_unit lm_chol $chol_x $y0

# Store above the row
set store_y [expr { $y0 + max($height(gram), $height(chol)) + $channel }]
lassign [lm_place_unit lm_wstore $x0 $store_y] store_x store_y

# Array column and its neighbours
# The column's input end is its lower edge, beside the store's right edge. The weight build stands
# below it, right of a narrow column for the job control, the ingress to the right of the input
# stage and the egress above the output end.
set array_x [expr { $x0 + $width(store) + $channel }]
set control_x [lm_snap $array_x $step_x]
set control_w [expr { max($width(seq), $width(regs), $width(dma)) }]
set build_x [expr { max($array_x + ($width(array) - $width(build)) / 2,
  $control_x + $control_w + $channel) }]
lassign [lm_place_unit lm_wbuild $build_x $y0] build_x build_y
set array_y [expr { $build_y + $height(build) + $channel }]
lassign [lm_place_unit lm_array $array_x $array_y] array_x array_y
set array_right [expr { $array_x + $width(array) }]
set array_top [expr { $array_y + $height(array) }]

lm_place_unit lm_ingress [expr { $array_right + $channel }] $array_y
lm_place_unit lm_egress [expr { $array_x + ($width(array) - $width(egress)) / 2 }] \
  [expr { $array_top + $channel }]

# Job control column
# The sequencer sits at the top, under the array's corner and nearest the ingress, the register
# block below it and the DMA at the die edge.
set seq_y [lm_snap_down [expr { $array_y - $channel - $height(seq) }] $step_y]
set regs_y [lm_snap_down [expr { $seq_y - $channel - $height(regs) }] $step_y]
if { $y0 + $height(dma) + $channel > $regs_y } {
  error "top_place: the job control column does not fit below the array"
}
lm_place_unit lm_seq $control_x $seq_y
lm_place_unit lm_regs_jobq $control_x $regs_y
lm_place_unit lm_dma $control_x $y0

# No two blocks may come closer than the halos
set placed {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend placed $inst
  }
}
set halo [expr { round(2.0 * $dbu) }]
for { set i 0 } { $i < [llength $placed] } { incr i } {
  set a [[lindex $placed $i] getBBox]
  for { set j [expr { $i + 1 }] } { $j < [llength $placed] } { incr j } {
    set b [[lindex $placed $j] getBBox]
    if { [$a xMin] < [$b xMax] + 2 * $halo && [$b xMin] < [$a xMax] + 2 * $halo
         && [$a yMin] < [$b yMax] + 2 * $halo && [$b yMin] < [$a yMax] + 2 * $halo } {
      error "top_place: [[lindex $placed $i] getName] and [[lindex $placed $j] getName] overlap"
    }
  }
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
