# Top-level tests of lm_top in the C++ testbench
#
# Every test runs the same binary, built once from HARNESS_RTL (the top's file list).

HARNESS_DIR := $(BUILD)/harness
HARNESS_BIN := $(HARNESS_DIR)/obj/harness
HARNESS_RTL ?= rtl/lm_top.f
HARNESS_SOURCES := $(sort $(wildcard dv/harness/*.cpp)) dv/model/lm_model.cpp dv/model/lm_job_model.cpp
HARNESS_DEPS := $(HARNESS_SOURCES) $(wildcard dv/harness/*.h dv/model/*.h sw/include/*.h) $(HARNESS_RTL) \
  $(wildcard rtl/*.sv rtl/*.f rtl/*.vlt rtl/gen/*)
# The design's run-once code is built at -O1, which saves minutes of build on the full top
HARNESS_OPT := OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O1
HARNESS_CFLAGS := -std=c++17 -ffp-contract=off -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/model -I$(CURDIR)/sw/include

$(HARNESS_BIN): $(HARNESS_DEPS)
	@mkdir -p $(HARNESS_DIR)
	@echo "build harness from $(HARNESS_RTL)"
	@$(VERILATOR) $(VERILATOR_CXX_FLAGS) --top-module lm_top --Mdir $(HARNESS_DIR)/obj -o harness \
	  -CFLAGS "$(HARNESS_CFLAGS)" -MAKEFLAGS "$(HARNESS_OPT)" -f $(HARNESS_RTL) \
	  $(abspath $(HARNESS_SOURCES)) > $(HARNESS_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(HARNESS_DIR)/build.log; echo "harness build FAILED, log $(HARNESS_DIR)/build.log"; \
	       rm -f $@; exit 1; }

.PHONY: harness
harness: $(HARNESS_BIN)

# Seeds are fixed; each test prints its simulated cycles
TOP_TESTS := top_regs top_ul_small top_ul_64x16 top_dl_small top_dl_64x16 top_ul_dl_mix top_reset_mid \
  top_sizes top_faults top_precode_207 top_linerate_slot top_abort_switch top_watchdog top_short_stream top_errors \
  top_robust
TESTS += $(TOP_TESTS)
top_regs_SEED := 1
top_ul_small_SEED := 2
top_ul_64x16_SEED := 3
top_dl_small_SEED := 4
top_dl_64x16_SEED := 5
top_ul_dl_mix_SEED := 6
top_reset_mid_SEED := 7
top_sizes_SEED := 8
top_faults_SEED := 9
top_precode_207_SEED := 10
top_linerate_slot_SEED := 11
top_linerate_slot_TIMEOUT := 3600
top_abort_switch_SEED := 12
top_watchdog_SEED := 13
top_short_stream_SEED := 14
top_errors_SEED := 15
top_robust_SEED := 16
# About two minutes of CPU, while top_robust_10k in LONG_TESTS runs all 10,000 jobs
top_robust_JOBS := 1200

# Longer runs stay out of make test; make test-long runs them
LONG_TESTS := top_robust_10k
top_robust_10k_SEED := 17
top_robust_10k_JOBS := 10000
top_robust_10k_TIMEOUT := 7200
ifneq ($(filter test-long $(addprefix test-,$(LONG_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(LONG_TESTS)
endif

$(foreach t,$(TOP_TESTS) $(LONG_TESTS),$(eval $(t)_KIND := cxxrun)$(eval $(t)_HARNESS := $(HARNESS_BIN))\
  $(eval $(t)_ARGS := --test $(t) --seed $($(t)_SEED)$(if $($(t)_JOBS), --jobs $($(t)_JOBS))))
$(addprefix test-,$(TOP_TESTS) $(LONG_TESTS)): $(HARNESS_BIN)

.PHONY: test-long
test-long:
	@rm -f $(foreach t,$(LONG_TESTS),$(TEST_DIR)/$(t)/result)
	-@$(MAKE) --no-print-directory -k $(addprefix test-,$(LONG_TESTS))
	@$(PYTHON) dv/scripts/test_summary.py --dir $(TEST_DIR) --known dv/tests/known_issues.txt $(LONG_TESTS)

# Numeric checks whose jobs a script writes. The script runs the harness, which compares every job
# with the reference, and then judges the outputs and records in float64.
TOP_SCRIPT_TESTS := top_num_ul top_num_dl top_accuracy
TESTS += $(TOP_SCRIPT_TESTS)
top_num_ul_KIND := py
top_num_ul_TOP := dv/scripts/top_numeric.py
top_num_ul_ARGS := ul --name top_num_ul --seed 21 --harness $(HARNESS_BIN)
top_num_dl_KIND := py
top_num_dl_TOP := dv/scripts/top_numeric.py
top_num_dl_ARGS := dl --name top_num_dl --seed 22 --harness $(HARNESS_BIN)
top_accuracy_KIND := py
top_accuracy_TOP := dv/scripts/top_accuracy.py
top_accuracy_ARGS := --name top_accuracy --seed 23 --channels 192 --harness $(HARNESS_BIN)
top_accuracy_TIMEOUT := 1200
$(addprefix test-,$(TOP_SCRIPT_TESTS)): $(HARNESS_BIN)
