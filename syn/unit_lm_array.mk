# MAC array, laid out with its four groups as blocks (make pnr PNR_BLOCKS=lm_array_group)

# Die
# A group abstract is 302.4 um by 602.9 um. Two columns of two groups are 1,216 um high, with a
# 120 um channel below them for the right column's operands and 60 um above. The channel left of
# the left column is 120 um, the one between the columns 200 um (gather and output stage) and the
# one right of the right column 100 um (the right half's stage).
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1028.16 1399.68
export CORE_AREA = 2.16 2.16 1026.00 1397.52

# Groups and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/array_place.tcl
export MACRO_PLACE_HALO = 2 2

# Operands, loads, build steps and the swap pulse to the store use the left edge. Results and drain
# words leave on the top edge, towards the egress and the weight build.
export LM_PIN_EDGES = top:o_res_*,o_drain_* left:*

# The array routes over its groups on M7, above the M6 that the groups use
export MAX_ROUTING_LAYER = M7
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Global placement is neither timing nor routability driven. With both, a layout of the array with
# its rows as blocks had run for 33 minutes and grown to 4.8 GB by overflow 0.17, each timing step
# buffering the long wires anew, and repair after placement buffers them once.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
