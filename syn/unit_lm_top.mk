# Whole top, laid out with its units as hard blocks

# Die
# The blocks take about 3 mm2 and the channels between them 30 um (60 um in the middle of the
# array), with 20 um from the die edge for the pins of the top.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2052.0 1920.24
export CORE_AREA = 2.16 2.16 2049.84 1918.08

# Blocks and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/top_place.tcl
export PDN_TCL = $(LM_ROOT)/syn/top_pdn.tcl
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Signals cross the blocks on M8 and M9, the only layers that the unit abstracts leave open
export MAX_ROUTING_LAYER = M9
