# OpenROAD-flow-scripts configuration of Lalitpur-MIMO on asap7

LM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# One unit or lm_top, laid out from its synthesized netlist
LM_UNIT ?= lm_top
LM_NETLIST ?= $(LM_ROOT)/build/synth/$(LM_UNIT)/$(LM_UNIT).v

export DESIGN_NAME = $(LM_UNIT)
export DESIGN_NICKNAME = $(LM_UNIT)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(LM_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(LM_ROOT)/rtl/lm_top.f))
export VERILOG_DEFINES = -D LM_MACROS
export SYNTH_NETLIST_FILES = $(LM_NETLIST)
export SDC_FILE = $(LM_ROOT)/syn/lm_top.sdc

# RAM macros
# The abstract of fakeregfile_128x64 is read from a copy that make pnr writes with its M4 supply
# rects trimmed to 72 nm from the signal pins (syn/macro_abstract.py). The platform's copy puts
# them 24 nm from the pins, which the detailed router cannot enter without a spacing violation.
LM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
LM_TRIMMED_MACROS = fakeregfile_128x64
LM_ABSTRACT_DIR ?= $(error LM_ABSTRACT_DIR must name the folder of the trimmed abstracts)
lm_lef = $(if $(filter $(1),$(LM_TRIMMED_MACROS)),$(LM_ABSTRACT_DIR),$(PLATFORM_DIR)/lef)/$(1).lef
export ADDITIONAL_LEFS = $(foreach m,$(LM_MACROS),$(call lm_lef,$(m))) $(LM_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(foreach m,$(LM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Blocks
# Units laid out before and read from their abstracts (make pnr-abstract): a LEF, a GDS and one
# timing model per corner each. The GDS of each block goes into the merged GDS of the parent. They
# take the supply grid of syn/block_pdn.tcl unless the unit has its own.
export LM_BLOCKS ?=
LM_BLOCK_DIR ?= $(LM_ROOT)/build/blocks
LM_BLOCK_LEFS = $(foreach b,$(LM_BLOCKS),$(LM_BLOCK_DIR)/$(b).lef)
export ADDITIONAL_GDS = $(foreach b,$(LM_BLOCKS),$(LM_BLOCK_DIR)/$(b).gds)
lm_block_libs = $(foreach b,$(LM_BLOCKS),$(LM_BLOCK_DIR)/$(b)_$(1).lib)
ifneq ($(strip $(LM_BLOCKS)),)
export PDN_TCL = $(LM_ROOT)/syn/block_pdn.tcl
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call lm_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call lm_block_libs,BC)

# Floorplan and placement
# Units have thousands of ports, so pins take every track on two layers each way, and the
# units whose edge is too short for their pins get a lower utilization.
LM_UTILIZATION_lm_seq = 20
LM_UTILIZATION_lm_dma = 30
LM_UTILIZATION_lm_egress = 30
LM_UTILIZATION_lm_ingress = 30
export CORE_UTILIZATION ?= $(or $(LM_UTILIZATION_$(LM_UNIT)),40)
export PLACE_DENSITY ?= 0.60
# Units route on M2 to M6 and take their pins there, so that a parent holding one as a block can
# run its own supply straps and wires over it from M7 up. A parent sets its own top layer.
export MAX_ROUTING_LAYER ?= M6
export IO_PLACER_H ?= M4 M6
export IO_PLACER_V ?= M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# Pins go to the edges that face each bundle's partner on the top's floorplan
# (LM_PIN_EDGES in the unit's settings)
export PRE_IO_PLACEMENT_TCL ?= $(LM_ROOT)/syn/block_pins.tcl

# Hold repair aims this far above zero in the layouts whose final extraction found a hold miss
# that the repair after global routing did not see. The array's result ports missed by 26 ps with
# no margin, and the top's ports by up to 94 ps.
LM_HOLD_MARGIN_lm_chol = 20
LM_HOLD_MARGIN_lm_wbuild = 20
LM_HOLD_MARGIN_lm_dma = 20
LM_HOLD_MARGIN_lm_array = 40
LM_HOLD_MARGIN_lm_top = 60
ifneq ($(LM_HOLD_MARGIN_$(LM_UNIT)),)
export HOLD_SLACK_MARGIN ?= $(LM_HOLD_MARGIN_$(LM_UNIT))
endif

# Reset timing after placement, and the corner summary
export PRE_CTS_TCL = $(LM_ROOT)/syn/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(LM_ROOT)/syn/pnr_final.tcl

# Settings of one unit, where it has its own
-include $(LM_ROOT)/syn/unit_$(LM_UNIT).mk
