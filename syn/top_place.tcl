# Block placement of lm_top

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Margins
# The channels beside the array groups hold the array's fan-out and gather stages. The middle one
# takes the results and drain words of both columns, so it is the widest.
# Blocks are snapped to 1.728 um across and 8.64 um up, the least steps that keep their pins on
# the tracks of M2 to M7 and their edges on the sites and rows of the top.
set edge_margin 20.0
set channel 30.0
set outer_channel 60.0
set middle_channel 250.0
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

proc lm_place { inst x y orient } {
  global step_x step_y
  set x [lm_snap $x $step_x]
  set y [lm_snap $y $step_y]
  place_inst -name [$inst getName] -location [list $x $y] -orientation $orient -status FIRM
  puts [format "top_place: %s at %.3f %.3f %s" [$inst getName] $x $y $orient]
}

# A unit is placed from its abstract, with its lower left corner at x, y
proc lm_place_unit { master_name x y } {
  lm_master_size $master_name
  set insts [lm_inst_of $master_name]
  if { [llength $insts] != 1 } {
    error "top_place: expected one instance of $master_name, found [llength $insts]"
  }
  lm_place [lindex $insts 0] $x $y R0
}

# Units and array groups only
# A unit synthesized into the top would bring its cells and RAMs, which the floorplan has no room
# for, so any macro other than a unit or a group stops the layout.
set units {lm_wstore lm_dma lm_seq lm_regs_jobq lm_gram lm_chol lm_wbuild lm_egress lm_ingress}
foreach inst [$block getInsts] {
  set master_name [[$inst getMaster] getName]
  if { [[$inst getMaster] isBlock] && $master_name ni $units && $master_name ne "lm_array_group" } {
    error "top_place: [$inst getName] ($master_name) is neither a unit nor an array group"
  }
}

# Sizes
foreach {key master_name} {
  store lm_wstore group lm_array_group dma lm_dma seq lm_seq regs lm_regs_jobq gram lm_gram
  chol lm_chol build lm_wbuild egress lm_egress ingress lm_ingress
} {
  lassign [lm_master_size $master_name] width($key) height($key)
}

# Weight store
set x0 [lm_snap $edge_margin $step_x]
set y0 [lm_snap $edge_margin $step_y]
lm_place_unit lm_wstore $x0 $y0

# Array groups
# Group g stands at level g mod 2 of column g / 2, so each column holds one half of the array.
# The right column is mirrored, so both turn their results and drain words to the middle channel
# and their operands to the outer channels.
set groups [lm_inst_of lm_array_group]
if { [llength $groups] != 4 } {
  error "top_place: expected 4 array groups, found [llength $groups]"
}
set group_pitch [lm_snap $height(group) $step_y]
set left_x [lm_snap [expr { $x0 + $width(store) + $outer_channel }] $step_x]
set right_x [lm_snap [expr { $left_x + $width(group) + $middle_channel }] $step_x]
foreach inst $groups {
  if { ![regexp {g_group\\?\[(\d+)\\?\]} [$inst getName] -> index] } {
    error "top_place: no group index in [$inst getName]"
  }
  set y [expr { $y0 + ($index % 2) * $group_pitch }]
  if { $index < 2 } {
    lm_place $inst $left_x $y R0
  } else {
    lm_place $inst $right_x $y MY
  }
}
set array_right [expr { $right_x + $width(group) + $outer_channel }]
set array_top [expr { $y0 + $group_pitch + $height(group) }]
set bottom_top [expr { max($y0 + $height(store), $array_top) }]

# Job control and the weight path along the top
# DMA and sequencer stand at the left with the registers above them, then gram and chol.
set y1 [expr { $bottom_top + $channel }]
set x $x0
lm_place_unit lm_dma $x $y1
lm_place_unit lm_seq [expr { $x + $width(dma) + $channel }] $y1
lm_place_unit lm_regs_jobq $x [expr { $y1 + max($height(dma), $height(seq)) + $channel }]
set x [expr { $x + max($width(regs), $width(dma) + $channel + $width(seq)) + $channel }]
lm_place_unit lm_gram $x $y1
set x [expr { $x + $width(gram) + $channel }]
lm_place_unit lm_chol $x $y1
set x [expr { $x + $width(chol) + $channel }]

# Over the array
# The weight build, the egress and the ingress meet the array with their lower edges. The build
# and the egress share the middle channel, where the drain and result selects sit, unless chol
# pushes the build further right.
set middle [expr { $left_x + $width(group) + $middle_channel / 2 }]
set x [expr { max($x, $middle - $channel / 2 - $width(build)) }]
lm_place_unit lm_wbuild $x $y1
set x [expr { $x + $width(build) + $channel }]
lm_place_unit lm_egress $x $y1
set x [expr { $x + $width(egress) + $channel }]
lm_place_unit lm_ingress $x $y1
foreach master_name {lm_wbuild lm_egress lm_ingress} {
  set box [[lindex [lm_inst_of $master_name] 0] getBBox]
  if { [$box xMin] / double($dbu) >= $array_right
       || [$box xMax] / double($dbu) <= $left_x - $outer_channel } {
    error "top_place: $master_name does not stand over the array"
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
