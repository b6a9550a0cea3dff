# Layout settings of lm_ingress

# On M6 the hold repair after the clock tree runs out of buffers, also on a macro's write data, so
# a second repair with a larger allowance follows it
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export LM_HOLD_BUFFER_PERCENT = 50
