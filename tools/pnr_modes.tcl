# One timing mode per corner, sourced by every laypnr step of the flow as its PLATFORM_TCL

# Platform's own settings
set lm_platform_tcl [file join $::env(PLATFORM_DIR) liberty_suppressions.tcl]
if { [file exists $lm_platform_tcl] } {
  source $lm_platform_tcl
}

# The flow's read_liberty.tcl puts all corners into one mode, and align_virtual_clocks then gives
# port_clock a latency that spans the trees of both corners (LPN-0102). We give each corner a
# mode and a scene of its own instead, so that port_clock follows the tree of its own corner.
# Scenes cannot change mode once made, so define_corners itself is replaced.
if { [info commands lm_flow_define_corners] eq "" } {
  rename define_corners lm_flow_define_corners
  proc define_corners { args } {
    foreach corner $args {
      set_mode $corner
    }
    foreach corner $args {
      define_scene $corner -mode $corner -liberty {}
    }
    set ::lm_modes $args
    puts "lm: timing modes [join $args {, }], one scene each"
  }

  # The SDC goes into every mode. Constraint commands run while it is read stay in its mode.
  rename read_sdc lm_flow_read_sdc
  proc read_sdc { args } {
    if { ![info exists ::lm_modes] || "-mode" in $args } {
      return [uplevel 1 [list lm_flow_read_sdc {*}$args]]
    }
    set ::lm_reading_sdc 1
    try {
      foreach mode $::lm_modes {
        uplevel 1 [list lm_flow_read_sdc -mode $mode {*}$args]
      }
    } finally {
      unset ::lm_reading_sdc
    }
    set_mode [lindex $::lm_modes 0]
  }

  # Constraint changes that the flow and our hooks make after reading the SDC go into every mode
  # too. Clocks belong to one mode, so a list of clocks is passed on by name and looked up again
  # in each mode. A hook that needs another constraint command must add it to the list below.
  proc lm_every_mode { command args } {
    if { ![info exists ::lm_modes] || [info exists ::lm_reading_sdc] } {
      return [uplevel 1 [list lm_flow_$command {*}$args]]
    }
    set clock_args {}
    foreach arg $args {
      if { [string is list -strict $arg] && [llength $arg] > 0
        && [lsearch -not -regexp $arg {_p_Clock$}] < 0 } {
        lappend clock_args [lmap clock $arg { get_name $clock }]
      } else {
        lappend clock_args ""
      }
    }
    set command_mode [sta::cmd_mode_name]
    try {
      foreach mode $::lm_modes {
        set_mode $mode
        set mode_args [lmap arg $args names $clock_args {
          expr { $names eq "" ? $arg : [get_clocks $names] }
        }]
        uplevel 1 [list lm_flow_$command {*}$mode_args]
      }
    } finally {
      set_mode $command_mode
    }
  }
  foreach command {
    create_clock create_generated_clock set_propagated_clock unset_propagated_clock
    set_clock_latency unset_clock_latency set_clock_uncertainty
    set_input_delay set_output_delay set_false_path set_max_delay set_min_delay
    set_multicycle_path unset_path_exceptions set_case_analysis set_disable_timing
  } {
    rename $command lm_flow_$command
    interp alias {} $command {} lm_every_mode $command
  }
}
