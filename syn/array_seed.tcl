# Start of global placement in lm_array
# The flow starts global placement with every cell in the middle of the die, which in the array lies
# inside the groups. The placer then pushes the cells out sideways into the narrow channels beside
# the groups, and in the first layout it left most of the output stage's gain and beat registers
# there, up to 700 um below the output channel. We start each cell in the channel of its own stage
# instead and make the placer keep that start. Registers go by name (LM_ARRAY_OUTPUT_REGS names
# those of the output stage, every other register belongs to the input stage), but a register that
# drives a group's reset pin starts beside that pin. Each other cell goes with the first register,
# group or port that its output drives.

set block [ord::get_db_block]
set core [$block getCoreArea]
set output_patterns $::env(LM_ARRAY_OUTPUT_REGS)

# Groups and axis
set axis column
if { [info exists ::env(LM_ARRAY_AXIS)] } {
  set axis $::env(LM_ARRAY_AXIS)
}
set groups {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] eq "lm_array_group" } {
    set box [$inst getBBox]
    lappend groups [list [expr { $axis eq "column" ? [$box yMin] : [$box xMin] }] $inst]
  }
}
if { [llength $groups] != 4 } {
  error "array_seed: expected 4 groups, found [llength $groups]"
}
set groups [lsort -integer -index 0 $groups]
set first_group [lindex $groups 0 1]
set first [$first_group getBBox]
set last [[lindex $groups end 1] getBBox]
if { $axis eq "column" } {
  set middle [expr { ([$first yMin] + [$last yMax]) / 2 }]
} else {
  set middle [expr { ([$first xMin] + [$last xMax]) / 2 }]
}

# Registers by name, and the register that drives a group's reset pin beside that pin
set reset_start {}
foreach group $groups {
  set inst [lindex $group 1]
  set iterm [$inst findITerm i_rst_n]
  set net [$iterm getNet]
  if { $net eq "NULL" } {
    continue
  }
  set box [$iterm getBBox]
  set group_box [$inst getBBox]
  set x [expr { ([$box xMin] + [$box xMax]) / 2 }]
  set y [expr { ([$box yMin] + [$box yMax]) / 2 }]
  # Out of the group by 5 um across its nearest edge
  set out [expr { round(5 * [$block getDbUnitsPerMicron]) }]
  set gaps [list [expr { $x - [$group_box xMin] }] [expr { [$group_box xMax] - $x }] \
    [expr { $y - [$group_box yMin] }] [expr { [$group_box yMax] - $y }]]
  switch [lsearch -exact $gaps [tcl::mathfunc::min {*}$gaps]] {
    0 { set x [expr { [$group_box xMin] - $out }] }
    1 { set x [expr { [$group_box xMax] + $out }] }
    2 { set y [expr { [$group_box yMin] - $out }] }
    3 { set y [expr { [$group_box yMax] + $out }] }
  }
  foreach driver [$net getITerms] {
    if { [$driver isOutputSignal] && [string match CORE* [[[$driver getInst] getMaster] getType]] } {
      lappend reset_start [$driver getInst] [list $x $y]
    }
  }
}
array set start_at $reset_start

array set stage {}
set open {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![string match CORE* [$master getType]] || [$inst isFixed] } {
    continue
  }
  if { [string match DFF* [$master getName]] } {
    set name [$inst getName]
    regsub {(\\?\[|\$).*} $name {} base
    set stage($inst) input
    foreach pattern $output_patterns {
      if { [string match $pattern $base] || [string match $pattern $name] } {
        set stage($inst) output
        break
      }
    }
  } else {
    lappend open $inst
  }
}

# Other cells by what they drive, pass by pass. A port counts for the output stage if it lies past
# the middle of the groups along the axis.
while { [llength $open] > 0 } {
  set still {}
  foreach inst $open {
    set label ""
    foreach iterm [$inst getITerms] {
      if { ![$iterm isOutputSignal] || [set net [$iterm getNet]] eq "NULL" } {
        continue
      }
      foreach sink [$net getITerms] {
        set other [$sink getInst]
        if { ![$sink isInputSignal] || $other eq $inst } {
          continue
        }
        if { [info exists stage($other)] } {
          set label $stage($other)
          if { [info exists start_at($other)] } {
            set start_at($inst) $start_at($other)
          }
          break
        }
        if { [[$other getMaster] getName] eq "lm_array_group" } {
          set label [expr { $other eq $first_group ? "input" : "output" }]
          break
        }
      }
      if { $label eq "" } {
        foreach bterm [$net getBTerms] {
          set box [$bterm getBBox]
          set place [expr { $axis eq "column" ? [$box yMin] : [$box xMin] }]
          set label [expr { $place > $middle ? "output" : "input" }]
          break
        }
      }
      if { $label ne "" } {
        break
      }
    }
    if { $label eq "" } {
      lappend still $inst
    } else {
      set stage($inst) $label
    }
  }
  if { [llength $still] == [llength $open] } {
    # Cells that drive only each other start with the input stage
    foreach inst $still {
      set stage($inst) input
    }
    break
  }
  set open $still
}

# Start points, the middle of each stage's channel
if { $axis eq "column" } {
  set centre_x [expr { ([$core xMin] + [$core xMax]) / 2 }]
  set start(input) [list $centre_x [expr { ([$core yMin] + [$first yMin]) / 2 }]]
  set start(output) [list $centre_x [expr { ([$last yMax] + [$core yMax]) / 2 }]]
} else {
  set centre_y [expr { ([$core yMin] + [$core yMax]) / 2 }]
  set start(input) [list [expr { ([$core xMin] + [$first xMin]) / 2 }] $centre_y]
  set start(output) [list [expr { ([$last xMax] + [$core xMax]) / 2 }] $centre_y]
}
set count(input) 0
set count(output) 0
foreach inst [array names stage] {
  if { [info exists start_at($inst)] } {
    $inst setLocation {*}$start_at($inst)
  } else {
    $inst setLocation {*}$start($stage($inst))
  }
  $inst setPlacementStatus PLACED
  incr count($stage($inst))
}
puts "array_seed: $count(input) cells start in the input channel, $count(output) in the output channel"

# The flow buffers the ports after this script and places each buffer at its port, where it now
# starts, and a buffer left unplaced starts there too. The flow also always asks for the start in
# the middle of the die, so that request is dropped here.
rename global_placement lm_stock_global_placement
proc global_placement { args } {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set moved 0
  foreach inst [$block getInsts] {
    if { [$inst isPlaced] || ![string match CORE* [[$inst getMaster] getType]] } {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net eq "NULL" || [llength [$net getBTerms]] == 0 } {
        continue
      }
      set box [[lindex [$net getBTerms] 0] getBBox]
      set x [expr { min(max([$box xMin], [$core xMin]), [$core xMax] - 1000) }]
      set y [expr { min(max([$box yMin], [$core yMin]), [$core yMax] - 1000) }]
      $inst setLocation $x $y
      $inst setPlacementStatus PLACED
      incr moved
      break
    }
  }
  puts "array_seed: $moved port buffers start at their ports"
  set kept [lsearch -all -inline -not -exact $args -force_center_initial_place]
  lm_stock_global_placement {*}$kept -skip_initial_place
}
