# OpenROAD-flow-scripts configuration of lm_top on asap7

LM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = lm_top
export DESIGN_NICKNAME = lalitpur_mimo
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(LM_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(LM_ROOT)/rtl/lm_top.f))
export VERILOG_DEFINES = -D LM_MACROS
export SDC_FILE = $(LM_ROOT)/syn/lm_top.sdc

# RAM macros
LM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(LM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export SYNTH_HIERARCHICAL = 1
