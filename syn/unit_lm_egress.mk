# Layout settings of lm_egress

# Pins by partner. Results from the array below, output streams at the die edge on the right,
# the register block and the sequencer on the left.
export LM_PIN_EDGES = bottom:i_res_* right:o_mant_*,i_mant_tready,o_mlyr_*,i_mlyr_tready left:*
