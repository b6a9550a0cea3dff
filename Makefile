# Lalitpur-MIMO build
#
#   make lint            Verilator -Wall and slang on every module top and on lm_top
#   make test            every registered test, then a summary; SIM=verilator runs sv tests in Verilator
#   make coverage        line and branch coverage in Verilator; `make test coverage` runs each test once
#   make test-<name>     one test
#   make elab            synthesis reads the design and refuses latches, loops, undriven and multiply driven nets
#   make synth           synthesis of every unit and of the full-size lm_top (not run in CI);
#                        SYNTH_TOP=<top> synthesizes that one top
#   make pnr             layout of every block, then of lm_array and lm_top from their blocks, after
#                        make synth (not run in CI); PNR_UNIT=<unit> lays out that one unit
#   make pnr-abstract    the block abstract of $(PNR_UNIT) (LEF, GDS and a timing model per corner)
#   make equiv           equivalence of the netlist of $(EQ_UNIT) with its RTL; equiv-pnr, of the routed one
#   make gatesim         unit testbenches on synthesized netlists, from X (dv/tests/gate.mk)
#
# Tests register in dv/tests/<unit>.mk; dv/tests/common.mk describes the variables. Every test runs from
# the repository root, writes into build/test/<name>/ and leaves build/test/<name>/result holding PASS or
# FAIL. A test passes only if it exits 0 and its log holds the line "TEST PASSED <name>".

SHELL := bash
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
SIM ?= simulator
PYTHON ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)

include tools/tools.mk
include dv/tests/common.mk
include $(sort $(filter-out dv/tests/common.mk,$(wildcard dv/tests/*.mk)))

# Sources
PKG_FILES := $(wildcard rtl/lm_pkg.sv) $(sort $(filter-out rtl/lm_pkg.sv,$(wildcard rtl/*_pkg.sv)))
MODULE_FILES := $(sort $(filter-out $(PKG_FILES),$(wildcard rtl/lm_*.sv)))
MODULE_TOPS := $(basename $(notdir $(MODULE_FILES)))
MACRO_MODELS := dv/tb/lm_macro_models.sv
HAVE_TOP := $(and $(wildcard rtl/lm_top.sv),$(wildcard rtl/lm_top.f))

.PHONY: all lint test elab synth pnr clean
all: lint test elab

# Lint
# Each module is linted as its own top in the simulation build and in the macro build, whose macro
# models are read as a library. lm_top is linted from its file list once it exists.
VERILATOR ?= verilator
SLANG ?= slang
LINT_DIR := $(BUILD)/lint
LINT_BUILDS := sim macro
LINT_DEFINES_sim :=
LINT_DEFINES_macro := -DLM_MACROS
LINT_LIBS_sim :=
LINT_LIBS_macro := -v $(MACRO_MODELS)
LINT_SOURCES = $(PKG_FILES) rtl/$(1).sv -y rtl
LINT_TOP_SOURCES := -f rtl/lm_top.f
LINT_TOPS := $(if $(HAVE_TOP),$(filter-out lm_top,$(MODULE_TOPS)),$(MODULE_TOPS))
LINT_TARGETS := $(foreach b,$(LINT_BUILDS),$(foreach m,$(LINT_TOPS),lint-$(b)-$(m)))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --timing rtl/lint.vlt
SLANG_LINT := $(SLANG) --quiet --error-limit 20 -Werror

lint: $(LINT_TARGETS) $(if $(HAVE_TOP),$(foreach b,$(LINT_BUILDS),lint-$(b)-top-list))
	@echo "lint passed: $(words $^) runs"

define lint_rule
.PHONY: lint-$(1)-$(2)
lint-$(1)-$(2):
	@mkdir -p $(LINT_DIR)/$(1)
	@echo "lint $(1) $(2)"
	@$(VERILATOR_LINT) $(LINT_DEFINES_$(1)) --top-module $(3) $(4) $(LINT_LIBS_$(1)) \
	  > $(LINT_DIR)/$(1)/$(2).verilator.log 2>&1 \
	  || { cat $(LINT_DIR)/$(1)/$(2).verilator.log; echo "lint FAILED (Verilator): $(1) $(2)"; exit 1; }
	@$(SLANG_LINT) $(LINT_DEFINES_$(1)) --top $(3) $(4) $(LINT_LIBS_$(1)) \
	  > $(LINT_DIR)/$(1)/$(2).slang.log 2>&1 \
	  || { cat $(LINT_DIR)/$(1)/$(2).slang.log; echo "lint FAILED (slang): $(1) $(2)"; exit 1; }
endef
$(foreach b,$(LINT_BUILDS),$(foreach m,$(LINT_TOPS),$(eval $(call lint_rule,$(b),$(m),$(m),$(call LINT_SOURCES,$(m))))))
$(foreach b,$(LINT_BUILDS),$(eval $(call lint_rule,$(b),top-list,lm_top,$(LINT_TOP_SOURCES))))

# Tests
TEST_DIR := $(BUILD)/test
TEST_TARGETS := $(addprefix test-,$(TESTS))

# With coverage among the goals, the tests run on the coverage builds (dv/tests/coverage.mk)
test:
	@rm -f $(foreach t,$(TESTS),$(TEST_DIR)/$(t)/result $(TEST_DIR)/$(t)/coverage.dat)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(COVERAGE_WITH_TEST) $(TEST_TARGETS)
	@$(PYTHON) dv/scripts/test_summary.py --dir $(TEST_DIR) --known dv/tests/known_issues.txt $(TESTS)

$(foreach t,$(TESTS),$(eval $(call test_rule,$(t))))

# Elaboration by synthesis
# Every module top and lm_top are read in the macro build. The macro models are read as trusted
# library cells, so their bodies are not judged.
ELAB_DIR := $(BUILD)/elab
ELAB_TOPS := $(MODULE_TOPS)
ELAB_TARGETS := $(addprefix elab-,$(ELAB_TOPS))

elab: $(ELAB_TARGETS)
	@echo "elab passed: $(words $^) tops"

define elab_rule
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $(ELAB_DIR)
	@echo "elab $(1)"
	@$(SYN_LINT) --top $(1) -DLM_MACROS --ours $(MACRO_MODELS) \
	  $(if $(filter lm_top,$(1)),-f rtl/lm_top.f,$(PKG_FILES) rtl/$(1).sv -y rtl) \
	  > $(ELAB_DIR)/$(1).log 2>&1 \
	  || { cat $(ELAB_DIR)/$(1).log; echo "elab FAILED: $(1)"; exit 1; }
endef
$(foreach m,$(ELAB_TOPS),$(eval $(call elab_rule,$(m))))

# Hierarchy of the layout
# The units and the array group are laid out flat. lm_array holds four groups as blocks, and lm_top
# holds the units and lm_array as blocks.
UNIT_BLOCKS := lm_seq lm_dma lm_regs_jobq lm_ingress lm_egress lm_gram lm_chol lm_wstore lm_wbuild
ARRAY_BLOCKS := lm_array_group
TOP_BLOCKS := $(UNIT_BLOCKS) lm_array

# Synthesis
# Modules in $(SYNTH_BLOCKS) stay single cells of the netlist, timed by the model of the slow corner
# that make pnr-abstract left in $(BLOCK_DIR). Without SYNTH_TOP, make synth takes every flat block
# and the whole of lm_top, flat and at full size, into $(SYNTH_FULL_DIR), where no layout reads it.
SYNTH_ONE := $(filter command line environment,$(origin SYNTH_TOP))
SYNTH_TOP ?= lm_top
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_BLOCKS ?=
SYNTH_FULL_DIR := $(BUILD)/synth/full
BLOCK_DIR ?= $(BUILD)/blocks
synth_sources = $(if $(filter lm_top,$(1)),-f rtl/lm_top.f,$(PKG_FILES) rtl/$(1).sv -y rtl)

.PHONY: synth-one synth-all synth-full
synth: $(if $(SYNTH_ONE),synth-one,synth-all)

synth-one:
	@mkdir -p $(SYNTH_DIR)
	SYNTH_BLOCKS="$(SYNTH_BLOCKS)" BLOCK_DIR=$(abspath $(BLOCK_DIR)) $(SYN_RUN) $(SYNTH_TOP) $(SYNTH_DIR) \
	  $(call synth_sources,$(SYNTH_TOP))

synth-all: synth-full
	@for top in $(UNIT_BLOCKS) $(ARRAY_BLOCKS); do \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$top SYNTH_BLOCKS= || exit 1; done

synth-full:
	@mkdir -p $(SYNTH_FULL_DIR)
	SYNTH_BLOCKS= $(SYN_RUN) lm_top $(SYNTH_FULL_DIR) $(call synth_sources,lm_top)

# Layout
# The stock flow lays out the netlist of make synth for $(PNR_UNIT). Its synthesis step is skipped by
# placing the netlist and the SDC where the flow keeps them and marking both as up to date (-o).
PNR_ONE := $(filter command line environment,$(origin PNR_UNIT))
PNR_UNIT ?= $(SYNTH_TOP)
PNR_NETLIST ?= $(BUILD)/synth/$(PNR_UNIT)/$(PNR_UNIT).v
PNR_DIR := $(abspath $(BUILD))/pnr/$(PNR_UNIT)
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base
PNR_CORES ?= 4
PNR_ARGS ?=
# A stage of the flow to stop after, for trials; the report needs the whole flow
PNR_STAGE ?= finish
# Units laid out before, placed as hard blocks from their abstracts in $(BLOCK_DIR)
PNR_BLOCKS ?=
PNR_BLOCK_FILES := $(foreach b,$(PNR_BLOCKS),$(addprefix $(abspath $(BLOCK_DIR))/$(b),.lef .gds _WC.lib _BC.lib))
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  LM_ABSTRACT_DIR=$(PNR_DIR)/abstract LM_UNIT=$(PNR_UNIT) LM_NETLIST=$(abspath $(PNR_NETLIST)) \
  LM_BLOCKS="$(PNR_BLOCKS)" LM_BLOCK_DIR=$(abspath $(BLOCK_DIR)) \
  NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS) $(PNR_ARGS)

.PHONY: pnr-one pnr-all
pnr: $(if $(PNR_ONE),pnr-one,pnr-all)

pnr-one:
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make synth SYNTH_TOP=$(PNR_UNIT)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@for f in $(PNR_BLOCK_FILES); do \
	  test -s $$f || { echo "pnr: no block abstract $$f, run make pnr-abstract for its unit"; exit 1; }; done
	@mkdir -p $(PNR_RESULTS)
	@rm -f $(PNR_DIR)/summary.txt
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp syn/lm_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PYTHON) syn/macro_abstract.py $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef \
	  $(PNR_DIR)/abstract/fakeregfile_128x64.lef
	set -o pipefail; $(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_STAGE) 2>&1 \
	  | tee $(PNR_DIR)/flow.log > /dev/null
	$(if $(filter finish,$(PNR_STAGE)),set -o pipefail; $(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_UNIT) $(PNR_BLOCKS) | tee $(PNR_DIR)/summary.txt,@echo "pnr: stopped after $(PNR_STAGE), no report")

# The abstract of a laid-out unit, for a layout that holds the unit as a block: its LEF, its GDS and
# one timing model per corner, written from the routed design and copied to $(BLOCK_DIR)
PNR_ABSTRACT_FILES := $(addprefix $(PNR_RESULTS)/$(PNR_UNIT),.lef _WC.lib _BC.lib)

.PHONY: pnr-abstract
pnr-abstract:
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr-abstract: no layout of $(PNR_UNIT), run make pnr"; exit 1; }
	@test -s $(PNR_RESULTS)/6_final.gds || { echo "pnr-abstract: no GDS of $(PNR_UNIT), run make pnr"; exit 1; }
	@rm -f $(PNR_ABSTRACT_FILES)
	set -o pipefail; $(PNR_FLOW) do-generate_abstract 2>&1 | tee $(PNR_DIR)/abstract.log > /dev/null
	@for f in $(PNR_ABSTRACT_FILES); do \
	  test -s $$f || { echo "pnr-abstract: $$f was not written"; exit 1; }; done
	@mkdir -p $(BLOCK_DIR)
	cp $(PNR_ABSTRACT_FILES) $(BLOCK_DIR)/
	cp $(PNR_RESULTS)/6_final.gds $(BLOCK_DIR)/$(PNR_UNIT).gds

# Every layout in the order of the hierarchy. A layout that misses still leaves its abstract, so
# that its parent is laid out as well, and make pnr fails at the end if any layout missed or
# stopped. The parents are synthesized here, once the abstracts of their blocks exist.
PNR_ALL := $(UNIT_BLOCKS) $(ARRAY_BLOCKS) lm_array lm_top
pnr_blocks_lm_array := $(ARRAY_BLOCKS)
pnr_blocks_lm_top := $(TOP_BLOCKS)
PNR_STATUS := $(BUILD)/pnr/status

pnr-all:
	@rm -rf $(PNR_STATUS) && mkdir -p $(PNR_STATUS)
	@$(foreach unit,$(PNR_ALL),$(call pnr_step,$(unit),$(pnr_blocks_$(unit))))
	@set -o pipefail; $(PYTHON) syn/pnr_summary.py $(BUILD)/pnr $(PNR_ALL) | tee $(BUILD)/pnr/summary.txt

# pnr_step UNIT BLOCKS: synthesis of a parent on its blocks, the layout and the abstract
define pnr_step
if $(if $(2),$(MAKE) --no-print-directory synth SYNTH_TOP=$(1) SYNTH_BLOCKS="$(2)" &&) \
  $(MAKE) --no-print-directory pnr PNR_UNIT=$(1) PNR_BLOCKS="$(2)"; \
then echo PASS > $(PNR_STATUS)/$(1); else echo FAIL > $(PNR_STATUS)/$(1); fi; \
$(if $(filter-out lm_top,$(1)),$(MAKE) --no-print-directory pnr-abstract PNR_UNIT=$(1) PNR_BLOCKS="$(2)" \
  || echo "no abstract" >> $(PNR_STATUS)/$(1);) \
$(MAKE) --no-print-directory pnr-clean-stages PNR_UNIT=$(1);
endef

# The databases between the stages of a layout, which make pnr deletes once the layout and its
# abstract are done. The final layout, its netlist, GDS, parasitics and reports stay. All of them
# together would need over 100 GB of disk (27 GB for lm_wbuild alone).
.PHONY: pnr-clean-stages
pnr-clean-stages:
	rm -f $(PNR_RESULTS)/1_synth.odb $(PNR_RESULTS)/[2345]_*.odb $(PNR_RESULTS)/6_1_*.odb $(PNR_RESULTS)/6_1_merged.gds \
	  $(PNR_RESULTS)/route.guide

# Gate-level simulation of unit netlists (dv/tests/gate.mk)
.PHONY: gatesim
gatesim:
	@rm -f $(foreach t,$(GATE_TESTS),$(TEST_DIR)/$(t)/result)
	-@$(MAKE) --no-print-directory -k $(addprefix test-,$(GATE_TESTS))
	@$(PYTHON) dv/scripts/test_summary.py --dir $(TEST_DIR) --known dv/tests/known_issues.txt $(GATE_TESTS)

# Equivalence
# equiv proves the netlist of make synth for $(EQ_UNIT) against its RTL, and equiv-pnr proves the
# routed netlist of make pnr against the synthesized one. Only a proof passes. The modules in
# $(EQ_BLOCKS) stay black boxes in both designs and are compared at their pins, so each of them
# needs a proof of its own. They default to the blocks that synthesis kept, and must be exactly
# those. The pins of their abstracts in $(BLOCK_DIR) are checked against the RTL ports, and a
# block without an abstract fails the check.
EQ_UNIT ?= $(SYNTH_TOP)
EQ_BLOCKS ?= $(strip $(file < $(BUILD)/synth/$(EQ_UNIT)/blocks))
EQ_DIR := $(BUILD)/equiv/$(EQ_UNIT)
# EQ_GOLDEN_X=dont_care lets an X of the RTL take any value, which proves less than the default
EQ_GOLDEN_X ?= free
EQ_ENV = EQ_BLOCKS="$(EQ_BLOCKS)" EQ_BLOCK_DIR=$(abspath $(BLOCK_DIR)) EQ_GOLDEN_X=$(EQ_GOLDEN_X) \
  PYTHON=$(PYTHON)
EQ_SOURCES := $(if $(filter lm_top,$(EQ_UNIT)),-f rtl/lm_top.f,$(PKG_FILES) rtl/$(EQ_UNIT).sv -y rtl)

.PHONY: equiv equiv-pnr
equiv:
	$(EQ_ENV) $(EQ_RUN) rtl $(EQ_UNIT) $(BUILD)/synth/$(EQ_UNIT) $(EQ_DIR)/rtl $(EQ_SOURCES)

equiv-pnr:
	$(EQ_ENV) $(EQ_RUN) net $(EQ_UNIT) $(BUILD)/synth/$(EQ_UNIT)/$(EQ_UNIT).v \
	  $(BUILD)/pnr/$(EQ_UNIT)/results/asap7/$(EQ_UNIT)/base/6_final.v $(EQ_DIR)/pnr \
	  $(if $(strip $(EQ_BLOCKS)),$(EQ_SOURCES))

clean:
	rm -rf $(LINT_DIR) $(TEST_DIR) $(ELAB_DIR) $(BUILD)/synth $(BUILD)/pnr $(BUILD)/equiv $(BUILD)/gate
