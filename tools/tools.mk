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
