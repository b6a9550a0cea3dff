# Gate-level runs of unit and top-level netlists in the simulator
#
# Each test runs a unit testbench on the netlist of make synth (same BUILD) with the PDK's cell models
# and our macro models, four-state, so every flop starts at X and one that reset misses shows. They stay
# out of make test because the netlists are not built there; make gatesim runs them.

GATE_DIR := $(BUILD)/gate
GATE_LIBS := $(GATE_DIR)/libs.f
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))

$(GATE_LIBS): $(MACRO_MODELS)
	@mkdir -p $(@D)
	@test -n "$(GATE_CELL_MODELS)" || { echo "no cell models under FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@printf -- '-v %s\n' $(GATE_CELL_MODELS) $(MACRO_MODELS) > $@

gate_netlist = $(BUILD)/synth/$(1)/$(1).v

# Units with unpacked array ports get a wrapper with the RTL ports around the flat netlist
define gate_wrapper_rule
$(GATE_DIR)/$(1).sv: $(call gate_netlist,$(1)) rtl/$(1).sv dv/scripts/gate_wrapper.py
	@mkdir -p $$(@D)
	$(PYTHON) dv/scripts/gate_wrapper.py wrap rtl/$(1).sv $(1) $(call gate_netlist,$(1)) $$@
endef
$(foreach u,lm_seq lm_egress,$(eval $(call gate_wrapper_rule,$(u))))

GATE_TESTS := gate_dma gate_gram gate_egress gate_seq
ifneq ($(filter gatesim $(addprefix test-,$(GATE_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(GATE_TESTS)
endif
$(addprefix test-,$(GATE_TESTS)): $(GATE_LIBS)

gate_dma_KIND := sv
gate_dma_TOP := tb_lm_dma
gate_dma_FILES := $(GATE_LIBS) rtl/lm_pkg.sv $(call gate_netlist,lm_dma) dv/tb/tb_lm_dma.sv
gate_dma_ARGS := $(SIM_GATE_FLAGS) +seed=1 +name=gate_dma

gate_gram_KIND := sv
gate_gram_TOP := tb_lm_gram
gate_gram_FILES := $(GATE_LIBS) rtl/lm_pkg.sv $(call gate_netlist,lm_gram) dv/tb/tb_lm_gram.sv
gate_gram_CSRC := dv/model/lm_model.cpp
gate_gram_CFLAGS := -Idv/model
gate_gram_ARGS := $(SIM_GATE_FLAGS) +seed=2 +blocks=20 +name=gate_gram
gate_gram_TIMEOUT := 3600

gate_egress_KIND := sv
gate_egress_TOP := tb_lm_egress
gate_egress_FILES := $(GATE_LIBS) rtl/lm_pkg.sv $(GATE_DIR)/lm_egress.sv dv/tb/tb_lm_egress.sv
gate_egress_CSRC := dv/model/lm_model.cpp
gate_egress_CFLAGS := -Idv/model
gate_egress_ARGS := $(SIM_GATE_FLAGS) +seed=2 +results=2000 +name=gate_egress
gate_egress_TIMEOUT := 3600
test-gate_egress: $(GATE_DIR)/lm_egress.sv

gate_seq_KIND := sv
gate_seq_TOP := tb_lm_seq
gate_seq_FILES := $(GATE_LIBS) rtl/lm_pkg.sv $(GATE_DIR)/lm_seq.sv dv/tb/tb_lm_seq.sv
gate_seq_ARGS := $(SIM_GATE_FLAGS) +seed=1 +jobs=44 +name=gate_seq
test-gate_seq: $(GATE_DIR)/lm_seq.sv

# Top-level replays: the C++ testbench runs one small job on the RTL and writes every port in every cycle,
# and the netlist of lm_top is then driven with those inputs and compared with those outputs from X. The
# trace is written again on every run, so it always follows the RTL and model of the working tree. The
# netlist is large (8 to 10 GB in the simulator), so gatesim-top runs one replay at a time under any -j.
GATE_TOP_NETLIST ?= $(call gate_netlist,lm_top)
GATE_TOP_TESTS := gate_top_ul gate_top_dl
gate_top_ul_SOURCE := top_ul_small
gate_top_dl_SOURCE := top_dl_small

# A top synthesized with blocks names them in the file blocks beside its netlist, and each block is then
# read from its own netlist, of make synth or, with GATE_BLOCK_NETLISTS=routed, of make pnr.
# GATE_NETLIST_<block> names another netlist for one block. A block with blocks of its own (lm_array
# with its groups) names them the same way, in the file blocks beside its netlist or else beside its
# synthesized netlist, and GATE_BLOCKS_<block> overrides that list.
GATE_TOP_BLOCKS ?= $(strip $(file < $(dir $(GATE_TOP_NETLIST))blocks))
GATE_BLOCK_NETLISTS ?= synth
gate_routed_netlist = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v
gate_stage_netlist = $(if $(filter routed,$(GATE_BLOCK_NETLISTS)),$(gate_routed_netlist),$(gate_netlist))
gate_block_netlist = $(or $(GATE_NETLIST_$(1)),$(call gate_stage_netlist,$(1)))
gate_block_file = $(firstword $(wildcard $(dir $(call gate_block_netlist,$(1)))blocks $(dir $(call gate_netlist,$(1)))blocks))
gate_inner_blocks = $(if $(filter-out undefined,$(origin GATE_BLOCKS_$(1))),$(GATE_BLOCKS_$(1)),$(if $(call gate_block_file,$(1)),$(strip $(file < $(call gate_block_file,$(1))))))
gate_all_blocks = $(foreach b,$(1),$(b) $(call gate_all_blocks,$(call gate_inner_blocks,$(b))))
GATE_BLOCKS = $(sort $(call gate_all_blocks,$(GATE_TOP_BLOCKS)))
GATE_TOP_LIST := $(GATE_DIR)/lm_top.f

# The list is written only when every module is defined once, in the netlists and the libraries
# together, and every block instance, in the top or in another block, connects every port of its block
# at the port's width. The simulator would take a second definition of a module with a warning and
# leave an unconnected or narrower port at Z, so this check runs before every replay.
.PHONY: gate-top-list
gate-top-list: $(GATE_LIBS)
	@echo "gate-level top: $(GATE_TOP_NETLIST)$(if $(GATE_BLOCKS), with $(GATE_BLOCK_NETLISTS) blocks $(GATE_BLOCKS))"
	@$(PYTHON) dv/scripts/gate_wrapper.py assemble --top lm_top --netlist $(GATE_TOP_NETLIST) \
	  $(foreach b,$(GATE_BLOCKS),--block $(b)=$(call gate_block_netlist,$(b))) --libs $(GATE_LIBS) \
	  $(GATE_TOP_LIST)

.PHONY: gatesim-top
gatesim-top:
	@rm -f $(foreach t,$(GATE_TOP_TESTS),$(TEST_DIR)/$(t)/result)
	-@$(MAKE) --no-print-directory -k -j1 $(addprefix test-,$(GATE_TOP_TESTS))
	@$(PYTHON) dv/scripts/test_summary.py --dir $(TEST_DIR) --known dv/tests/known_issues.txt $(GATE_TOP_TESTS)

ifneq ($(filter gatesim-top $(addprefix test-,$(GATE_TOP_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(GATE_TOP_TESTS)
endif

# The harness rule comes later, from top.mk, so the trace rules name its phony target
define gate_top_rule
$(GATE_DIR)/$(1).trace: harness
	@mkdir -p $(GATE_DIR)/$(1).rtl
	@echo "port trace of $($(1)_SOURCE) for $(1)"
	@LM_TEST_DIR=$(GATE_DIR)/$(1).rtl $$(HARNESS_BIN) --test $($(1)_SOURCE) --seed $$($($(1)_SOURCE)_SEED) \
	  --port-trace $$@.part </dev/null > $(GATE_DIR)/$(1).rtl/log 2>&1 \
	  && grep -qx 'TEST PASSED $($(1)_SOURCE)' $(GATE_DIR)/$(1).rtl/log \
	  || { tail -n 20 $(GATE_DIR)/$(1).rtl/log; echo "$($(1)_SOURCE) failed on the RTL, no trace for $(1)"; \
	       rm -f $$@.part; exit 1; }
	@mv $$@.part $$@

$(1)_KIND := sv
$(1)_TOP := tb_lm_top_gate
$(1)_FILES := $(GATE_LIBS) $(GATE_TOP_LIST) dv/tb/tb_lm_top_gate.sv
$(1)_ARGS := $(SIM_GATE_FLAGS) +trace=$(GATE_DIR)/$(1).trace +name=$(1)
$(1)_TIMEOUT := 7200
test-$(1): $(GATE_LIBS) gate-top-list $(GATE_DIR)/$(1).trace
endef
$(foreach t,$(GATE_TOP_TESTS),$(eval $(call gate_top_rule,$(t))))
