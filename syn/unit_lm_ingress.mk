# Layout settings of lm_ingress

# On M6 the hold repair after the clock tree runs out of buffers, also on a macro's write data, so
# a second repair with a larger allowance follows it
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export LM_HOLD_BUFFER_PERCENT = 50

# Pins by partner. Input streams at the die edge on the right. Filter beats go left to the input
# end of the array, and the register block and the sequencer are reached through the same channel.
export LM_PIN_EDGES = right:i_sant_*,o_sant_tready,i_slyr_*,o_slyr_tready left:*

# The FIFO's 17 register files stand in a grid in the middle, so that neither the stream inputs on
# the right nor the filter beats on the left are walled off by a row of macros along an edge
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/macro_grid.tcl
export LM_MACRO_COLUMNS = 9
export LM_MACRO_GAP_X = 6
export LM_MACRO_GAP_Y = 12
