# Layout settings of lm_wbuild

# Pins by partner. The build steps and drains meet the input end of the array above, everything
# else comes from the left (decomposition, gram, sequencer, store, DMA and register block).
export LM_PIN_EDGES = top:o_bld_valid,o_bld_first,o_bld_high,o_bld_conj,o_bld_row,o_bld_col,o_drain_*,i_drain_* left:*

# Pins two tracks apart and clear of the corners, so that the wires of neighbouring pins have room
# to turn and the two pin fields do not meet in a corner
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -corner_avoidance 20

# A wide die of about 863 x 531 um at 35 %. Its top edge faces most of the array's input end,
# and the column of weight build, array and egress stays within the top's die.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 0.615

# The macro placer walled the left and top pin fields off with rows of RAMs and packed the hold
# RAMs into the bottom right corner with 2 um between them. The 130 RAMs now stand in a grid in the
# middle, with room between the columns for the pins on the left side of each macro.
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/macro_grid.tcl
export LM_MACRO_COLUMNS = 26
export LM_MACRO_GAP_X = 14
export LM_MACRO_GAP_Y = 16

# Global routing may end with some overflow, which the detailed router is left to clear
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
