# MAC array, laid out with its 16 rows as blocks (make pnr PNR_BLOCKS=lm_array_row)

# Die
# A row abstract is 300.36 um by 151.18 um. The column of rows is 2,484 um high, with a 120 um
# channel on its left for the input registers and one of 155 um on its right for the drain and
# result select.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 578.88 2552.0
export CORE_AREA = 2.16 2.16 576.72 2549.84

# Rows and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/array_place.tcl
export MACRO_PLACE_HALO = 2 2

# Inputs enter on the left and outputs leave on the right, as in the rows
export LM_INPUT_EDGE = left
export LM_OUTPUT_EDGE = right
export PRE_IO_PLACEMENT_TCL = $(LM_ROOT)/syn/block_pins.tcl

# The array routes over its rows on M7, above the M6 that the rows use
export MAX_ROUTING_LAYER = M7
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Global placement is neither timing nor routability driven. With both, it had run for 33 minutes
# and grown to 4.8 GB by overflow 0.17, each timing step buffering the long wires to all 16 rows
# anew, and repair after placement buffers them once.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
