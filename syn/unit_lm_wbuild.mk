# Layout settings of lm_wbuild

# Pins by partner. The build steps and drains meet the array below, everything else comes from
# the left (decomposition, gram, sequencer, store, DMA and register block).
export LM_PIN_EDGES = bottom:o_bld_valid,o_bld_first,o_bld_high,o_bld_conj,o_bld_row,o_bld_col,o_drain_*,i_drain_* left:*
