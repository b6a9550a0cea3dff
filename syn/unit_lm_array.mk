# MAC array, laid out with its 16 rows as blocks (make pnr PNR_BLOCKS=lm_array_row)

# Die
# A row abstract is about 300 um by 151 um. Two columns of eight rows are 1,244 um high, with a
# 160 um channel below and above them. The channel left of the left column is 140 um, the one
# between the columns 300 um (the left half's gather and the right half's fan-out) and the one
# right of the right column 155 um.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1200.96 1572.48
export CORE_AREA = 2.16 2.16 1198.80 1570.32

# Rows and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/array_place.tcl
export MACRO_PLACE_HALO = 2 2

# Inputs enter on the left and outputs leave on the right, as in the rows
export LM_INPUT_EDGE = left
export LM_OUTPUT_EDGE = right

# The array routes over its rows on M7, above the M6 that the rows use
export MAX_ROUTING_LAYER = M7
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Global placement is neither timing nor routability driven. With both, it had run for 33 minutes
# and grown to 4.8 GB by overflow 0.17, each timing step buffering the long wires to all 16 rows
# anew, and repair after placement buffers them once.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
