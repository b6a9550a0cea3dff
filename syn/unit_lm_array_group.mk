# One group of four array rows, laid out flat as a block of lm_array

# The group routes on M2 to M6 and keeps its pins and supply straps there, like every unit, so the
# parent runs its supply and its own wires over the group from M7 up.
export MAX_ROUTING_LAYER = M6
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5

# Die
# Four groups abut in one column of lm_array, so the group is wide and low, and both sides are
# whole steps of the parent's placement grid (1.728 um across, 8.64 um up). The chain takes 8,023
# of the M5 and M3 tracks across the group on its way from the bottom edge to the top, so the
# group is wider than the old one turned on its side (604.8 um by 302.4 um), which left 345,000
# tracks of overflow in global routing, most of them vertical and in the middle of the group.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 864.0 388.8
export CORE_AREA = 2.16 2.16 861.84 386.64

# Chain pins on the bottom and top edges, placed once the supply grid is in, so every pin keeps off
# the M5 straps. The other pins go to the left edge.
export POST_PDN_TCL = $(LM_ROOT)/syn/column_pins.tcl
export PRE_IO_PLACEMENT_TCL =
export LM_CHAIN_EDGES = bottom top
export LM_CHAIN_LAYER = M5
export LM_SIDE_EDGE = left
export LM_SIDE_LAYER = M4
# The result chain and the row operands move on by one group's four places at every group
export LM_CHAIN_PLACES = i_res:16 i_exp:16 i_row:16

# Global placement is not timing driven. Nearly every path stays inside one row, the drain select
# is the longest and has most of the period, and repair after placement buffers it.
export GPL_TIMING_DRIVEN = 0
