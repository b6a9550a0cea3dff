# Chain pins of a block that abuts copies of itself in a column or a row
# Each forward pair (i_<name> and o_<name>) takes one place along the chain's input and output
# edges, the input on one and the output straight across on the other, and each drain pair
# (i_drain_<name> and o_drain_<name>) takes one the other way round, so the output pins of one
# block touch the input pins of the next. The pins without a partner go to a side edge, beside the
# parent's clock and reset.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set die [$block getDieArea]

# Edges and layers
# LM_CHAIN_EDGES names the forward chain's input and output edges (bottom top for a column, left
# right for a row), LM_CHAIN_LAYER the pin layers, which must run across those edges, and
# LM_SIDE_EDGE and LM_SIDE_LAYER the place of the other pins. The flow drops the pin layers of
# placement at this step, so the unit's settings name them again.
lassign $::env(LM_CHAIN_EDGES) in_edge out_edge
set chain_layers $::env(LM_CHAIN_LAYER)
set side_edge $::env(LM_SIDE_EDGE)
set side_layer $::env(LM_SIDE_LAYER)
if { [lsort [list $in_edge $out_edge]] ni {{bottom top} {left right}} } {
  error "column_pins: LM_CHAIN_EDGES must be two opposite edges"
}
set along_x [expr { $in_edge in {bottom top} }]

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

# Places
# Pins stand on the tracks of the chain layers and off the block's own supply straps of those
# layers, so the wire from a pin runs straight into the core. The script runs after the supply
# grid. A place is a track of one layer, and the places of all layers are taken in order along
# the edge.
set slots {}
foreach name $chain_layers {
  set layer [$tech findLayer $name]
  set grid [$block findTrackGrid $layer]
  set keep_out [expr { [$layer getSpacing] + [$layer getWidth] / 2 }]
  set straps {}
  foreach net [$block getNets] {
    if { ![$net isSpecial] } {
      continue
    }
    foreach swire [$net getSWires] {
      foreach box [$swire getWires] {
        if { [$box isVia] || [$box getTechLayer] ne $layer } {
          continue
        }
        if { $along_x && [$box getDY] > [$box getDX] } {
          lappend straps [list [expr { [$box xMin] - $keep_out }] [expr { [$box xMax] + $keep_out }]]
        } elseif { !$along_x && [$box getDX] > [$box getDY] } {
          lappend straps [list [expr { [$box yMin] - $keep_out }] [expr { [$box yMax] + $keep_out }]]
        }
      }
    }
  }
  set margin [expr { 4 * [$layer getPitch] }]
  if { $along_x } {
    set low [$die xMin]
    set high [$die xMax]
    set coords [$grid getGridX]
  } else {
    set low [$die yMin]
    set high [$die yMax]
    set coords [$grid getGridY]
  }
  foreach coord $coords {
    if { $coord < $low + $margin || $coord > $high - $margin } {
      continue
    }
    set free 1
    foreach strap $straps {
      if { $coord > [lindex $strap 0] && $coord < [lindex $strap 1] } {
        set free 0
        break
      }
    }
    if { $free } {
      lappend slots [list $coord $name]
    }
  }
}
set slots [lsort -integer -index 0 $slots]
set count [llength $pairs]
if { $count > [llength $slots] } {
  error "column_pins: $count pairs for [llength $slots] tracks of $chain_layers"
}

proc column_edge { edge } {
  set die [[ord::get_db_block] getDieArea]
  switch $edge {
    bottom { return [column_um [$die yMin]] }
    top { return [column_um [$die yMax]] }
    left { return [column_um [$die xMin]] }
    right { return [column_um [$die xMax]] }
  }
}

proc column_place { name layer edge coord along_x } {
  if { $along_x } {
    set location [list $coord [column_edge $edge]]
  } else {
    set location [list [column_edge $edge] $coord]
  }
  place_pin -pin_name $name -layer $layer -location $location -force_to_die_boundary
}

# Chain pairs
set index 0
foreach pair $pairs {
  lassign $pair key in_name out_name drain
  set slot [expr { $count > 1 ? int(round($index * ([llength $slots] - 1.0) / ($count - 1))) : 0 }]
  lassign [lindex $slots $slot] coord layer
  set coord [column_um $coord]
  if { $drain } {
    column_place $in_name $layer $out_edge $coord $along_x
    column_place $out_name $layer $in_edge $coord $along_x
  } else {
    column_place $in_name $layer $in_edge $coord $along_x
    column_place $out_name $layer $out_edge $coord $along_x
  }
  incr index
}

# A pin that did not land where asked breaks the column
foreach pair $pairs {
  lassign $pair key in_name out_name
  set in_box [[lindex [[$block findBTerm $in_name] getBPins] 0] getBBox]
  set out_box [[lindex [[$block findBTerm $out_name] getBPins] 0] getBBox]
  if { $along_x } {
    set apart [expr { [$in_box xMin] != [$out_box xMin] || [$in_box xMax] != [$out_box xMax] }]
  } else {
    set apart [expr { [$in_box yMin] != [$out_box yMin] || [$in_box yMax] != [$out_box yMax] }]
  }
  if { $apart } {
    error "column_pins: $in_name and $out_name do not line up"
  }
}

# Loose pins
# Spread around the middle of the side edge on every other track
set layer [$tech findLayer $side_layer]
set grid [$block findTrackGrid $layer]
set side_along_x [expr { $side_edge in {bottom top} }]
if { $side_along_x } {
  set side_tracks [$grid getGridX]
} else {
  set side_tracks [$grid getGridY]
}
set middle [expr { [llength $side_tracks] / 2 - [llength $loose] }]
if { $middle < 0 } {
  error "column_pins: [llength $loose] loose pins do not fit the $side_edge edge"
}
set index 0
foreach name [lsort -dictionary $loose] {
  set coord [column_um [lindex $side_tracks [expr { $middle + 2 * $index }]]]
  column_place $name $side_layer $side_edge $coord $side_along_x
  incr index
}

puts "column_pins: $count chain pairs on $chain_layers over [llength $slots] free tracks,\
  [llength $loose] pins on the $side_edge edge"
