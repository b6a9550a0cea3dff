# Layout settings of lm_dma

# Pins by partner. AXI on the left at the die edge, the register block above, the sequencer, gram
# and the weight build to the right.
export LM_PIN_EDGES = left:o_axi_*,i_axi_* top:i_dreq_*,o_dreq_ready,o_dbeat_*,i_cwr_*,o_cwr_* right:*
