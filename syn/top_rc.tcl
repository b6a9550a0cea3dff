# Wire parasitics of the estimates in lm_top

source $::env(PLATFORM_DIR)/setRC.tcl

# The platform sets no values for M8 and M9, on which the top crosses its blocks, and the estimates
# then priced those wires far below the extraction. The resistance is that of the extraction rules
# (rcx_patterns.rules), and the capacitance is M7's scaled by the rules' ratio of M8 and M9 to M7
# at twice the minimum spacing (0.81).
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.19E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.20E-01
