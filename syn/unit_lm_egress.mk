# Layout settings of lm_egress

# Pins by partner. Results from the array below, output streams at the die edge on the right,
# the register block and the sequencer on the left.
export LM_PIN_EDGES = bottom:i_res_* right:o_mant_*,i_mant_tready,o_mlyr_*,i_mlyr_tready left:*

# The FIFO's 17 register files stand in a grid in the middle. Along the right edge, where the
# macro placer puts them, they wall off the output stream pins and global routing overflows.
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/macro_grid.tcl
export LM_MACRO_COLUMNS = 9
export LM_MACRO_GAP_X = 6
export LM_MACRO_GAP_Y = 12
