# Team tools, included by the Makefile

# Simulator: compiles and runs at once; C and C++ DPI sources go on the same command line
POPPY ?= poppy
SIM_SEED ?= 1
SIM_RUN := $(POPPY) sim --seed $(SIM_SEED)

# Synthesis lint for make elab
GATESYN ?= gatesyn
SYN_LINT := $(GATESYN) lint --rules chip --no-latches

# Synthesis for make synth: tools/synth.sh TOP OUT_DIR SOURCES..
SYN_RUN := bash tools/synth.sh

# Router and equivalence checker, used by later targets
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# Router: the stock layout flow runs with laypnr in place of openroad. A floorplan hook has the
# virtual port clock of the SDC follow the clock tree, and every step times each corner in a mode
# of its own, so that the port clock follows the tree of its own corner.
LAYPNR_EXE := $(shell command -v $(LAYPNR))
PNR_FLOW_ARGS := OPENROAD_EXE=$(LAYPNR_EXE) PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
  PLATFORM_TCL=$(CURDIR)/tools/pnr_modes.tcl

# Equivalence: tools/equiv.sh rtl TOP SYNTH_DIR WORK_DIR SOURCES.. or net TOP GOLDEN.v CANDIDATE.v WORK_DIR
EQ_RUN := bash tools/equiv.sh

# Gate-level runs: timing checks and specify paths of the cell models off
SIM_GATE_FLAGS := -nospecify
