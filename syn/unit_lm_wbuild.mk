# Layout settings of lm_wbuild

# Pins by partner. The build steps and drains meet the input end of the array above, everything
# else comes from the left (decomposition, gram, sequencer, store, DMA and register block).
export LM_PIN_EDGES = top:o_bld_valid,o_bld_first,o_bld_high,o_bld_conj,o_bld_row,o_bld_col,o_drain_*,i_drain_* left:*

# Global routing on M6 leaves a little overflow (8,485 in 2 % of the die) beside the column of
# hold and operand RAMs at the right edge, and the detailed router is left to clear it
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
