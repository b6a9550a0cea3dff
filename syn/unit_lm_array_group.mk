# One group of four array rows, laid out flat as a block of lm_array

# The group routes on M2 to M6 and keeps its pins and supply straps there, like every unit, so the
# parent runs its supply and its own wires over the group from M7 up.
export MAX_ROUTING_LAYER = M6
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5

# Operands, controls and loads enter on the left. Results and drain words leave on the right,
# which faces the gather in the parent's middle channel.
export LM_INPUT_EDGE = left
export LM_OUTPUT_EDGE = right

# Twice as high as wide, about four rows stacked, so two groups fill a column of the array
export CORE_ASPECT_RATIO = 2

# Global placement is not timing driven. Nearly every path stays inside one row, the drain select
# is the longest and has most of the period, and repair after placement buffers it.
export GPL_TIMING_DRIVEN = 0
