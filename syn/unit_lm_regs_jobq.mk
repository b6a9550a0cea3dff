# Layout settings of lm_regs_jobq

# Pins by partner. APB and the interrupt on the left at the die edge, the DMA below, the job
# table's readers to the right.
export LM_PIN_EDGES = left:i_p*,o_prdata,o_pready,o_pslverr,o_irq bottom:o_dreq_*,i_dreq_ready,i_dbeat_*,o_cwr_*,i_cwr_* right:*
