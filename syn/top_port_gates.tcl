# Cells of the reset gate of the port handshakes, moved to their pins after global placement
#
# The port reset reaches each port handshake through one AND gate within the cycle, so the path
# from the reset pin through the gate to the handshake pin is a path from port to port with both
# port budgets charged. Placed for wire length alone, a gate sits anywhere on the line from its
# unit to its pin, and in the first layout of the top the gate of o_pready stood at the register
# block, 0.96 mm from its pin. This hook moves, for every port in LM_GATED_PORTS, the port buffer
# and the cells behind it that feed nothing else (the gate, and a gate shared by several of the
# ports) next to the pins, and the buffer of every port in LM_GATED_INPUTS next to its own pin.
# The gates get a second buffer of that input to themselves, so that the hold repair pads their
# short paths there and not on the trunk that carries the input on to the rest of the block.
# Detailed placement then legalizes them. The unit's own handshake runs from its register to the
# gate within the output budget.

foreach variable {LM_GATED_PORTS LM_GATED_INPUTS} {
  if { ![info exists ::env($variable)] || $::env($variable) eq "" } {
    error "lm: $variable must be set where syn/top_port_gates.tcl is the post-placement hook"
  }
}

# The flow sources this file inside a procedure, so the procedures below read the block
# themselves
set block [ord::get_db_block]

proc lm_pin_point { bterm } {
  set box [[lindex [$bterm getBPins] 0] getBBox]
  return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
}

# The point inside the core nearest to a pin, 10 um from the core's edge
proc lm_inside { point } {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set inset [expr {10 * [$block getDbUnitsPerMicron]}]
  lassign $point x y
  set x [expr {max([$core xMin] + $inset, min([$core xMax] - $inset, $x))}]
  set y [expr {max([$core yMin] + $inset, min([$core yMax] - $inset, $y))}]
  return [list $x $y]
}

proc lm_driver { net } {
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } { return [$iterm getInst] }
  }
  return ""
}

# A standard cell without state, which may move
proc lm_movable { inst } {
  set master [$inst getMaster]
  return [expr {[$master getType] eq "CORE" && ![$master isSequential]
    && [$inst getPlacementStatus] ne "FIRM" && [$inst getPlacementStatus] ne "LOCKED"}]
}

proc lm_move { inst point } {
  lassign $point x y
  $inst setLocation [expr {int($x)}] [expr {int($y)}]
  $inst setPlacementStatus PLACED
}

# The cone of each gated port: the port buffer, then up to two levels of movable cells behind it
set targets [dict create]
foreach name $::env(LM_GATED_PORTS) {
  set bterm [$block findBTerm $name]
  if { $bterm eq "NULL" } { error "lm: no port $name" }
  set point [lm_inside [lm_pin_point $bterm]]
  set level [list [lm_driver [$bterm getNet]]]
  for {set depth 0} {$depth < 3} {incr depth} {
    set next {}
    foreach inst $level {
      if { $inst eq "" || ![lm_movable $inst] } { continue }
      dict lappend targets [$inst getName] $point
      foreach iterm [$inst getITerms] {
        if { [$iterm isInputSignal] && [$iterm getNet] ne "NULL" } {
          lappend next [lm_driver [$iterm getNet]]
        }
      }
    }
    set level $next
  }
}

# A cell moves only if every cell it drives is in a cone, to the middle of the pins it serves
set moved 0
set gates [dict create]
dict for {name points} $targets {
  set inst [$block findInst $name]
  set own 1
  foreach iterm [$inst getITerms] {
    if { ![$iterm isOutputSignal] || [$iterm getNet] eq "NULL" } { continue }
    set net [$iterm getNet]
    if { [llength [$net getBTerms]] > 0 } { continue }
    foreach load [$net getITerms] {
      if { [$load isInputSignal] && ![dict exists $targets [[$load getInst] getName]] } { set own 0 }
    }
  }
  if { !$own } { continue }
  set sx 0
  set sy 0
  foreach point $points {
    lassign $point x y
    set sx [expr {$sx + $x}]
    set sy [expr {$sy + $y}]
  }
  set count [llength $points]
  lm_move $inst [list [expr {$sx / $count}] [expr {$sy / $count}]]
  dict set gates $name 1
  incr moved
}

proc lm_output_net { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] } { return [$iterm getNet] }
  }
  return "NULL"
}

set split 0
foreach name $::env(LM_GATED_INPUTS) {
  set bterm [$block findBTerm $name]
  if { $bterm eq "NULL" } { error "lm: no port $name" }
  set point [lm_inside [lm_pin_point $bterm]]
  set port_net [$bterm getNet]
  set buffers {}
  foreach iterm [$port_net getITerms] {
    set inst [$iterm getInst]
    if { [lm_movable $inst] } {
      lm_move $inst $point
      lappend buffers $inst
      incr moved
    }
  }
  if { [llength $buffers] != 1 } { error "lm: port $name has [llength $buffers] buffers, not one" }
  set buffer [lindex $buffers 0]
  set loads {}
  foreach iterm [[lm_output_net $buffer] getITerms] {
    if { [$iterm isInputSignal] && [dict exists $gates [[$iterm getInst] getName]] } {
      lappend loads $iterm
    }
  }
  if { [llength $loads] == 0 } { continue }
  set gate_buffer [odb::dbInst_create $block [$buffer getMaster] "lm_gate_buf_$name"]
  set gate_net [odb::dbNet_create $block "lm_gate_$name"]
  foreach iterm [$gate_buffer getITerms] {
    if { [$iterm isInputSignal] } { $iterm connect $port_net }
    if { [$iterm isOutputSignal] } { $iterm connect $gate_net }
  }
  foreach iterm $loads {
    $iterm disconnect
    $iterm connect $gate_net
  }
  lm_move $gate_buffer $point
  incr split [llength $loads]
}
puts "lm: moved $moved cells of the port reset gate to their pins, $split gates on their own input buffer"
