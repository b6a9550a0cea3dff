# Pin edges of a unit that is laid out as a block
# LM_PIN_EDGES holds groups of edge:pattern,pattern,.. (edges left, right, top and bottom), where
# the edge may be narrowed to a stretch as edge@from-to in um (right@700-900). A pin goes to the
# edge of the first group with a pattern that matches its port name. A pin that no
# group names goes to LM_INPUT_EDGE or LM_OUTPUT_EDGE by its direction, or anywhere if that edge
# is not set. The parent then meets each partner's bundle in the channel on the partner's side.
set block [ord::get_db_block]
set edges {left right top bottom}

set groups {}
if { [info exists ::env(LM_PIN_EDGES)] } {
  foreach group $::env(LM_PIN_EDGES) {
    set parts [split $group :]
    if { [llength $parts] != 2
         || ![regexp {^(left|right|top|bottom)(@([0-9.]+)-([0-9.]+))?$} [lindex $parts 0] -> side - from to] } {
      error "block_pins: cannot read the group '$group'"
    }
    set region [expr { $from eq "" ? "$side:*" : "$side:$from-$to" }]
    lappend groups [list $region [split [lindex $parts 1] ,]]
  }
}

foreach {direction variable} {INPUT LM_INPUT_EDGE OUTPUT LM_OUTPUT_EDGE} {
  set fallback($direction) ""
  if { [info exists ::env($variable)] && $::env($variable) ne "" } {
    if { $::env($variable) ni $edges } {
      error "block_pins: $variable is not an edge"
    }
    set fallback($direction) $::env($variable)
  }
}

set regions {}
foreach edge $edges {
  lappend regions "$edge:*"
}
foreach group $groups {
  if { [lindex $group 0] ni $regions } {
    lappend regions [lindex $group 0]
  }
}
foreach region $regions {
  set pins($region) {}
}
set free 0
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  set name [$bterm getName]
  regsub {\[[0-9]+\]$} $name {} port
  set edge ""
  foreach group $groups {
    foreach pattern [lindex $group 1] {
      if { [string match $pattern $port] } {
        set edge [lindex $group 0]
        break
      }
    }
    if { $edge ne "" } {
      break
    }
  }
  if { $edge eq "" && [info exists fallback([$bterm getIoType])] && $fallback([$bterm getIoType]) ne "" } {
    set edge "$fallback([$bterm getIoType]):*"
  }
  if { $edge eq "" } {
    incr free
  } else {
    lappend pins($edge) $name
  }
}

foreach region $regions {
  if { [llength $pins($region)] > 0 } {
    set_io_pin_constraint -pin_names $pins($region) -region $region
  }
  puts "block_pins: [llength $pins($region)] pins on $region"
}
puts "block_pins: $free pins on any edge"
