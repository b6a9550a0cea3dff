# Layout settings of lm_seq

# Pins by partner. The sequencer sits right of the DMA and below the register block, with gram,
# the weight build, ingress and egress to its right and the weight store below it.
export LM_PIN_EDGES = left:o_hreq_*,i_hreq_ready top:o_fetch_job,i_fetch,o_head_view_job,i_head_view,o_next_view_job,i_next_view,i_retire_*,o_stream_short_*,i_job_cancel bottom:i_bank_*,o_rd_open_*,o_load_*,i_load_*,o_rd_close_*,o_free_job* right:*
