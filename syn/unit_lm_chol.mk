# Layout settings of lm_chol

# Pins by partner. Matrices from gram on the left, inverses to the weight build on the right.
export LM_PIN_EDGES = right:o_inv_*,i_inv_ready left:*
