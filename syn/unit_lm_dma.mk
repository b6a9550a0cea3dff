# Layout settings of lm_dma

# Hold repair after the clock tree runs out of buffers on the output port paths, so a second
# repair with a larger allowance follows it
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export LM_HOLD_BUFFER_PERCENT = 50
