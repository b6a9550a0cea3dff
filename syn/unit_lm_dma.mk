# Layout settings of lm_dma

# Hold repair after the clock tree runs out of buffers on the output port paths, so a second
# repair with a larger allowance follows it
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export LM_HOLD_BUFFER_PERCENT = 50

# Pins by partner. AXI on the left at the die edge, the register block above, the sequencer, gram
# and the weight build to the right.
export LM_PIN_EDGES = left:o_axi_*,i_axi_* top:i_dreq_*,o_dreq_ready,o_dbeat_*,i_cwr_*,o_cwr_* right:*
