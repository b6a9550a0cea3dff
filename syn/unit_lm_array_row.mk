# One row of the MAC array, laid out as a block of lm_array

# The row routes up to M6, so the parent can run its supply straps and signals over the row on M7.
export MAX_ROUTING_LAYER = M6
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5

# Rows stack in a column with the shared operands on the left and the accumulators on the right
export LM_INPUT_EDGE = left
export LM_OUTPUT_EDGE = right

# A wide row keeps the column short and still leaves about half of the edge tracks free
export CORE_ASPECT_RATIO = 0.5
