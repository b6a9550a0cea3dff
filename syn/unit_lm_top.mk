# Whole top, laid out with its units and the array as hard blocks

# Die
# The blocks take about 3.6 mm2. The array column stands on the weight build, with the store to
# its left. The Gram and Cholesky blocks stand in the bottom row under the store, and a narrow
# column between them and the weight build holds the DMA, the register block and the sequencer,
# the last under the array's lower left corner. The ingress stands beside the column's input end
# and the egress above its output end. Channels are 30 um between blocks, and every block keeps
# 20 um from the die edge.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2388.096 2643.84
export CORE_AREA = 2.16 2.16 2385.936 2641.68

# Blocks and supply
export MACRO_PLACEMENT_TCL = $(LM_ROOT)/syn/top_place.tcl
export PDN_TCL = $(LM_ROOT)/syn/top_pdn.tcl
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Placement
# On a trial of the earlier floorplan each timing-driven pass of global placement buffered the
# wires between blocks anew and took 3 to 5 minutes, and the routability pass stalled as long. The
# cells of the top are placed for wire length alone and repaired after placement.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Routing
# Signals cross a unit on M7 to M9, where it routes up to M6, and the array on M8 and M9, where it
# also routes on M7. The pins of the top take M4 to M7 at the die edge.
export MAX_ROUTING_LAYER = M9
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# The estimates of the repairs need M8 and M9, which the platform's parasitics leave out
export LAYER_PARASITICS_FILE = $(LM_ROOT)/syn/top_rc.tcl

# The top's own ports leave at the die edges beside their units: APB, AXI and the interrupt at the
# bottom below the DMA and the register block, the streams on the right by ingress and egress.
# The port reset passes one AND gate to each port handshake within the cycle, a path from port to
# port that both port budgets charge. The reset and the ten handshakes therefore stand together on
# the right edge just above the ingress, and after global placement syn/top_port_gates.tcl moves
# the gates and the port buffers to those pins. Each unit's own handshake runs from its register
# to the gate within the output budget, up to about 1.9 mm (the DMA and the egress).
LM_HANDSHAKES = o_pready o_axi_awvalid o_axi_wvalid o_axi_bready o_axi_arvalid o_axi_rready \
  o_sant_tready o_slyr_tready o_mant_tvalid o_mlyr_tvalid
lm_comma := ,
lm_empty :=
lm_space := $(lm_empty) $(lm_empty)
export LM_PIN_EDGES = right@780-900:i_rst_n,$(subst $(lm_space),$(lm_comma),$(strip $(LM_HANDSHAKES))) \
  top:i_clk bottom:i_p*,o_prdata,o_pslverr,o_irq,o_axi_*,i_axi_* right:*
export POST_GLOBAL_PLACE_TCL = $(LM_ROOT)/syn/top_port_gates.tcl
export LM_GATED_PORTS = $(strip $(LM_HANDSHAKES))
export LM_GATED_INPUTS = i_rst_n

# The flow's IR-drop analysis stops on this grid, because the platform gives M8 and M9, which carry
# the top's straps, no sheet resistance. It is left out, so the IR drop of the top is not analysed.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
