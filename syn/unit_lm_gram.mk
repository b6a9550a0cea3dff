# Layout settings of lm_gram

# Pins by partner. Blocks and H beats come from the left, matrices, diagonals and the H store reads
# go to the decomposition and the weight build on the right.
export LM_PIN_EDGES = right:o_mat_*,i_mat_ready,i_hrd_*,o_hrd_data,o_diag_* left:*
