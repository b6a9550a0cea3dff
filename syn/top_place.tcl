# Block placement of lm_top

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Margins
# Blocks are snapped to 1.728 um across and 8.64 um up, the least steps that keep their pins on
# the tracks of M2 to M7 and their edges on the sites and rows of the top.
set edge_margin 20.0
set channel 30.0
set outer_channel 40.0
set middle_channel 100.0
set step_x 1.728
set step_y 8.64

proc lm_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

proc lm_master_size { master_name } {
  set master [[ord::get_db] findMaster $master_name]
  if { $master eq "NULL" } {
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
  puts "top_place: [$inst getName] at $x $y $orient"
}

proc lm_place_unit { master_name x y } {
  set insts [lm_inst_of $master_name]
  if { [llength $insts] != 1 } {
    error "top_place: expected one instance of $master_name, found [llength $insts]"
  }
  lm_place [lindex $insts 0] $x $y R0
}

# Sizes
foreach {key master_name} {
  build lm_wbuild chol lm_chol gram lm_gram
  regs lm_regs_jobq dma lm_dma seq lm_seq ingress lm_ingress egress lm_egress row lm_array_row
} {
  lassign [lm_master_size $master_name] width($key) height($key)
}

# Weight store
set x0 [lm_snap $edge_margin $step_x]
set y0 [lm_snap $edge_margin $step_y]
if { [llength [lm_inst_of lm_wstore]] == 1 } {
  lassign [lm_master_size lm_wstore] width(store) height(store)
  lm_place_unit lm_wstore $x0 $y0
} else {
  # Without its abstract the store is laid out in the top: its RAMs go in a grid of the same
  # footprint, with its cells in the gaps
  set rams [lm_inst_of fakeram7_256x256]
  lassign [lm_master_size fakeram7_256x256] ram_width ram_height
  set ram_pitch_x [lm_snap [expr { $ram_width + 12.0 }] $step_x]
  set ram_pitch_y [lm_snap [expr { $ram_height + 8.0 }] $step_y]
  set columns 26
  set index 0
  set named {}
  foreach inst $rams {
    lappend named [list [$inst getName] $inst]
  }
  foreach pair [lsort -dictionary -index 0 $named] {
    set inst [lindex $pair 1]
    lm_place $inst [expr { $x0 + ($index % $columns) * $ram_pitch_x }] \
      [expr { $y0 + ($index / $columns) * $ram_pitch_y }] R0
    incr index
  }
  set width(store) [expr { $columns * $ram_pitch_x }]
  set height(store) [expr { ceil($index / double($columns)) * $ram_pitch_y }]
}

# Array rows
# Row r stands at level r mod 8 of column r / 8. The right column is mirrored, so both turn
# their outputs to the middle channel and their shared operands to the outer channels.
set rows [lm_inst_of lm_array_row]
if { [llength $rows] != 16 } {
  error "top_place: expected 16 array rows, found [llength $rows]"
}
set row_pitch [lm_snap $height(row) $step_y]
set left_x [lm_snap [expr { $x0 + $width(store) + $outer_channel }] $step_x]
set right_x [lm_snap [expr { $left_x + $width(row) + $middle_channel }] $step_x]
foreach inst $rows {
  if { ![regexp {g_row\\?\[(\d+)\\?\]} [$inst getName] -> index] } {
    error "top_place: no row index in [$inst getName]"
  }
  set level [expr { $index % 8 }]
  set y [expr { $y0 + $level * $row_pitch }]
  if { $index < 8 } {
    lm_place $inst $left_x $y R0
  } else {
    lm_place $inst $right_x $y MY
  }
}
set array_right [expr { $right_x + $width(row) + $outer_channel }]
set array_top [expr { $y0 + 7 * $row_pitch + $height(row) }]
set bottom_top [expr { max($y0 + $height(store), $array_top) }]

# Weight path along the top
# DMA, sequencer and registers stack at the left, then gram, chol and the weight build, and the
# egress with the ingress above it at the right.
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

# The weight build moves right towards the middle channel of the array, as far as the egress
# leaves room
set middle [expr { $left_x + $width(row) + $middle_channel / 2 }]
set x [expr { max($x, min($middle - $width(build) / 2, \
  $array_right - $width(egress) - $channel - $width(build))) }]
lm_place_unit lm_wbuild $x $y1
set x [expr { $x + $width(build) + $channel }]
lm_place_unit lm_egress $x $y1
lm_place_unit lm_ingress $x [expr { $y1 + $height(egress) + $channel }]

# Every block must lie inside the core
set core [$block getCoreArea]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
       || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
    error "top_place: [$inst getName] reaches out of the core"
  }
}
