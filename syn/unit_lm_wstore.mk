# Layout settings of lm_wstore

# Placement without timing weights. The store's paths fan out to the pins of 216 macros spread
# over a die of 1.2 mm a side, so at its first timing look the placer saw unbuffered nets of up to
# 2 mm (about -24 ns). Its repair and net weights then swelled the wires twentyfold and it never
# settled. The resize step after placement and the repairs after the clock tree buffer them.
export GPL_TIMING_DRIVEN = 0

# Hold repair after the clock tree runs out of buffers on the output port paths, so a second
# repair with a larger allowance follows it
export POST_CTS_TCL = $(LM_ROOT)/syn/pnr_hold.tcl
export LM_HOLD_BUFFER_PERCENT = 50

# Pins by partner. Loads go right to the array. Writes, bank traffic and the time block full
# signal meet the weight build, the sequencer and the register block, which all stand right of
# the store's lower right corner on the top's floorplan, so those pins keep to the right half of
# the bottom edge. Spread over the whole edge, the writes ran up to 1.6 mm in the top.
export LM_PIN_EDGES = right:o_wload_*,i_swap_done bottom@600-1230:*
