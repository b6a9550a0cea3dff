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

# A unit without an abstract is laid out in the top, with its RAMs in a grid at the corner of
# its place and its cells around them
proc lm_place_rams { prefix x y columns } {
  global step_x step_y
  set named {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] isBlock] && [string match "${prefix}*" [$inst getName]] } {
      lappend named [list [$inst getName] $inst]
    }
  }
  if { $named eq {} } {
    error "top_place: no abstract and no RAMs of $prefix"
  }
  set pitch_x 0.0
  set pitch_y 0.0
  foreach pair $named {
    lassign [lm_master_size [[[lindex $pair 1] getMaster] getName]] width height
    set pitch_x [expr { max($pitch_x, [lm_snap [expr { $width + 12.0 }] $step_x]) }]
    set pitch_y [expr { max($pitch_y, [lm_snap [expr { $height + 8.0 }] $step_y]) }]
  }
  set index 0
  foreach pair [lsort -dictionary -index 0 $named] {
    lm_place [lindex $pair 1] [expr { $x + ($index % $columns) * $pitch_x }] \
      [expr { $y + ($index / $columns) * $pitch_y }] R0
    incr index
  }
  puts "top_place: $index RAMs of $prefix in $columns columns"
  return [list [expr { $columns * $pitch_x }] [expr { ceil($index / double($columns)) * $pitch_y }]]
}

# Sizes
foreach {key master_name} {
  build lm_wbuild gram lm_gram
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
  lm_place_rams u_wstore. $x0 $y0 26
  lassign {1235.252 1235.252} width(store) height(store)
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
if { [llength [lm_inst_of lm_chol]] == 1 } {
  lassign [lm_master_size lm_chol] width(chol) height(chol)
  lm_place_unit lm_chol $x $y1
} else {
  lm_place_rams u_chol. $x $y1 16
  lassign {404.0 404.0} width(chol) height(chol)
}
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
