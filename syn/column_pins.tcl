# Chain pins of a block that abuts copies of itself in a column
# Each forward pair (i_<name> and o_<name>) takes one position along the bottom and top edges,
# input below and output above, and each drain pair (i_drain_<name> and o_drain_<name>) takes one
# the other way round, so the output pins of one block touch the input pins of the next. The pins
# without a partner go to the left edge, beside the parent's clock and reset.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]

# The flow drops the pin layers of placement at this step, so the unit's settings name them again
set chain_layer $::env(LM_CHAIN_LAYER)
set side_layer $::env(LM_SIDE_LAYER)

proc column_um { value } {
  return [expr { $value / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
}

# Ports and bits
set bits {}
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  set name [$bterm getName]
  if { [regexp {^(.*)\[([0-9]+)\]$} $name -> port bit] } {
    if { ![info exists width($port)] || $width($port) <= $bit } {
      set width($port) [expr { $bit + 1 }]
    }
  } else {
    set port $name
    set bit 0
    set width($port) 1
  }
  set io($name) [$bterm getIoType]
  lappend bits [list $name $port $bit]
}

# Pairs
# A pair is keyed by the input bit. Every bus is spread over the whole edge, so that bit b of a
# W-bit bus stands near b / W of the way along. Lane l of the operands, loads, results and drain
# words then enters and leaves the block at about the same place.
# A bus that the block shifts by whole places (LM_CHAIN_PLACES names it with its number of places)
# is interleaved instead: bit o of every place stands together, so place p + n of the input is
# next to place p of the output.
set places [dict create]
if { [info exists ::env(LM_CHAIN_PLACES)] } {
  foreach entry $::env(LM_CHAIN_PLACES) {
    lassign [split $entry :] port count
    if { ![info exists width($port)] || $count < 1 || $width($port) % $count != 0 } {
      error "column_pins: cannot split $port into $count places"
    }
    dict set places $port $count
  }
}

proc column_key { bit width count } {
  set size [expr { $width / $count }]
  set place [expr { $bit / $size }]
  set offset [expr { $bit % $size }]
  return [expr { ($offset + ($place + 0.5) / $count) / $size }]
}

set pairs {}
set loose {}
foreach entry $bits {
  lassign $entry name port bit
  if { $io($name) ne "INPUT" } {
    continue
  }
  if { ![regexp {^i_(.*)$} $name -> rest] || ![info exists io(o_$rest)] } {
    lappend loose $name
    continue
  }
  if { $io(o_$rest) ne "OUTPUT" } {
    error "column_pins: o_$rest is not an output"
  }
  regsub {\[[0-9]+\]$} o_$rest {} out_port
  if { $width($out_port) != $width($port) } {
    error "column_pins: $port and $out_port differ in width"
  }
  set drain [string match {i_drain_*} $port]
  set paired(o_$rest) 1
  set count [expr { [dict exists $places $port] ? [dict get $places $port] : $width($port) }]
  lappend pairs [list [column_key $bit $width($port) $count] $name o_$rest $drain]
}
foreach entry $bits {
  set name [lindex $entry 0]
  if { $io($name) ne "INPUT" && ![info exists paired($name)] } {
    lappend loose $name
  }
}
set pairs [lsort -real -index 0 [lsort -dictionary -index 1 $pairs]]

# Positions
# Pins stand on the tracks of the chain layer and off the block's own supply straps of that layer,
# so the wire from a pin runs straight into the core. The script runs after the supply grid.
set layer [$tech findLayer $chain_layer]
set grid [$block findTrackGrid $layer]
set pitch [$layer getPitch]
set keep_out [expr { [$layer getSpacing] + [$layer getWidth] / 2 }]
set straps {}
foreach net [$block getNets] {
  if { ![$net isSpecial] } {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if { ![$box isVia] && [$box getTechLayer] eq $layer && [$box getDY] > [$box getDX] } {
        lappend straps [list [expr { [$box xMin] - $keep_out }] [expr { [$box xMax] + $keep_out }]]
      }
    }
  }
}
set margin [expr { 4 * $pitch }]
set tracks {}
foreach x [$grid getGridX] {
  if { $x < [$die xMin] + $margin || $x > [$die xMax] - $margin } {
    continue
  }
  set free 1
  foreach strap $straps {
    if { $x > [lindex $strap 0] && $x < [lindex $strap 1] } {
      set free 0
      break
    }
  }
  if { $free } {
    lappend tracks $x
  }
}
set count [llength $pairs]
if { $count > [llength $tracks] } {
  error "column_pins: $count pairs for [llength $tracks] tracks of $chain_layer"
}

# Chain pairs
set bottom [column_um [$die yMin]]
set top [column_um [$die yMax]]
set index 0
foreach pair $pairs {
  lassign $pair key in_name out_name drain
  set track [expr { $count > 1 ? int(round($index * ([llength $tracks] - 1.0) / ($count - 1))) : 0 }]
  set x [column_um [lindex $tracks $track]]
  if { $drain } {
    lassign [list $top $bottom] in_y out_y
  } else {
    lassign [list $bottom $top] in_y out_y
  }
  place_pin -pin_name $in_name -layer $chain_layer -location [list $x $in_y] -force_to_die_boundary
  place_pin -pin_name $out_name -layer $chain_layer -location [list $x $out_y] \
    -force_to_die_boundary
  incr index
}

# A pin that did not land where asked breaks the column
foreach pair $pairs {
  lassign $pair key in_name out_name
  set in_box [[lindex [[$block findBTerm $in_name] getBPins] 0] getBBox]
  set out_box [[lindex [[$block findBTerm $out_name] getBPins] 0] getBBox]
  if { [$in_box xMin] != [$out_box xMin] || [$in_box xMax] != [$out_box xMax] } {
    error "column_pins: $in_name and $out_name do not line up"
  }
}

# Loose pins
# Spread around the middle of the left edge on every other track
set layer [$tech findLayer $side_layer]
set grid [$block findTrackGrid $layer]
set side_tracks [$grid getGridY]
set middle [expr { [llength $side_tracks] / 2 - [llength $loose] }]
if { $middle < 0 } {
  error "column_pins: [llength $loose] loose pins do not fit the left edge"
}
set index 0
foreach name [lsort -dictionary $loose] {
  set y [column_um [lindex $side_tracks [expr { $middle + 2 * $index }]]]
  place_pin -pin_name $name -layer $side_layer -location [list [column_um [$die xMin]] $y] \
    -force_to_die_boundary
  incr index
}

puts "column_pins: $count chain pairs on $chain_layer over [llength $tracks] free tracks,\
  [llength $loose] pins on the left edge"
