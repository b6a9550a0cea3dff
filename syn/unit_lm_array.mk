# MAC array, laid out with its four groups as blocks (make pnr PNR_BLOCKS=lm_array_group)

# Die
# A group is 864 um by 388.8 um, and the four stand in one column 1,555.2 um high. Below them a
# 69.12 um channel holds the input stage and above them a 51.84 um one the output stage. The left
# channel (17.28 um) takes the clock, the reset and the group ties, and the right one keeps the
# groups 8.64 um off the die edge.
export LM_ARRAY_LEFT = 17.28
export LM_ARRAY_BOTTOM = 69.12
export CORE_UTILIZATION =
export DIE_AREA = 0 0 889.92 1676.16
export CORE_AREA = 2.16 2.16 887.76 1674.0

# Groups and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/array_place.tcl
export MACRO_PLACE_HALO = 2 2

# Global placement starts each cell in the channel of its own stage (syn/array_seed.tcl), not in the
# middle of the die among the groups. The registers of the output stage are named here, with the last
# stage of the reset wave, and every other register belongs to the input stage.
export PRE_GLOBAL_PLACE_TCL = $(LM_ROOT)/syn/array_seed.tcl
export LM_ARRAY_OUTPUT_REGS = gain_r staged_gain_r res_* out_* rst_wave_r?4?*


# Pins face the partners on the top's floorplan: the load words and the swap pulse the store on
# the left, the filter beats the ingress on the right, the results the egress above, and the build
# steps, drain requests and drain words the weight build below. The input stage sits at the lower
# end, so the side pins gather there.
export LM_PIN_EDGES = left:i_wload_*,o_swap_done right:i_filt_* top:o_res_* bottom:*

# The array routes over its groups on M7, above the M6 that the groups use
export MAX_ROUTING_LAYER = M7
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Global placement is neither timing nor routability driven. With both, a layout of the array with
# its rows as blocks had run for 33 minutes and grown to 4.8 GB by overflow 0.17, each timing step
# buffering the long wires anew, and repair after placement buffers them once.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Hold repair after the clock tree and after global routing stopped at the flow's buffer limit
# with result ports still short, and the final extraction found them up to 25 ps short at the fast
# corner. Both repairs run a second time with a larger allowance.
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(LM_ROOT)/syn/pnr_hold_grt.tcl
export LM_HOLD_BUFFER_PERCENT = 50
