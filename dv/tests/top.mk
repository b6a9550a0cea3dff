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

# $(call top_test,NAME) makes NAME a test of the harness, run as --test NAME --seed $(NAME_SEED), with
# --jobs $(NAME_JOBS) where that is set. The caller adds NAME to TESTS and sets NAME_SEED before the
# call, and NAME_TIMEOUT where the default limit does not do.
define top_test
$(1)_KIND := cxxrun
$(1)_HARNESS := $(HARNESS_BIN)
$(1)_ARGS := --test $(1) --seed $($(1)_SEED)$(if $($(1)_JOBS), --jobs $($(1)_JOBS))
test-$(1): $(HARNESS_BIN)
endef

# Seeds are fixed; each test prints its simulated cycles
TOP_TESTS := top_regs top_ul_small top_ul_64x16 top_dl_small top_dl_64x16 top_ul_dl_mix top_reset_mid \
  top_sizes top_faults top_precode_207 top_linerate_slot top_abort_switch top_watchdog top_short_stream top_errors \
  top_sizes_100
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
top_sizes_100_SEED := 18
top_sizes_100_JOBS := 100

# Robustness: 10,000 single-block jobs in eight shards of 1,250 that make runs in parallel. A shard
# reseeds every batch of 25 jobs, counting up from its first seed, so the seed ranges below must
# stay 50 apart.
ROBUST_SHARDS := $(addprefix top_robust_shard,0 1 2 3 4 5 6 7)
ROBUST_SHARD_JOBS := 1250
ROBUST_SHARD_TIMEOUT := 1800
top_robust_shard0_SEED := 1600
top_robust_shard1_SEED := 1650
top_robust_shard2_SEED := 1700
top_robust_shard3_SEED := 1750
top_robust_shard4_SEED := 1800
top_robust_shard5_SEED := 1850
top_robust_shard6_SEED := 1900
top_robust_shard7_SEED := 1950

# A shard runs in a rule that always succeeds and keeps the exit code, its times and its log. A failed
# shard would otherwise stop make -k from running top_robust, which must still add up the others.
define robust_run_rule
.PHONY: robust-run-$(1)
robust-run-$(1): $(HARNESS_BIN)
	@echo "robustness shard $(1), seeds from $($(1)_SEED)"
	@dir=$$(TEST_DIR)/robust_runs/$(1); rm -rf $$$$dir && mkdir -p $$$$dir && date +%s.%N > $$$$dir/started; \
	  LM_TEST_DIR=$$$$dir timeout $(ROBUST_SHARD_TIMEOUT) $(HARNESS_BIN) --test $(1) --seed $($(1)_SEED) \
	    --jobs $(ROBUST_SHARD_JOBS) </dev/null > $$$$dir/log 2>&1; \
	  echo $$$$? > $$$$dir/exit_code; times > $$$$dir/times; date +%s.%N > $$$$dir/finished
endef
$(foreach t,$(ROBUST_SHARDS),$(eval $(call robust_run_rule,$(t))))

# Each shard's test checks its run, and top_robust checks them all and adds them up. A shard's test
# names the harness, and takes over the run's coverage counts, so that make coverage can count it.
TESTS += $(ROBUST_SHARDS) top_robust
$(foreach t,$(ROBUST_SHARDS) top_robust,$(eval $(t)_KIND := py)$(eval $(t)_TOP := dv/scripts/robust_total.py))
$(foreach t,$(ROBUST_SHARDS),$(eval $(t)_ARGS = --dir $$(TEST_DIR)/robust_runs --name $(t) --jobs $(ROBUST_SHARD_JOBS) $(t))\
  $(eval $(t)_HARNESS := $(HARNESS_BIN))$(eval test-$(t): robust-run-$(t)))
top_robust_ARGS = --dir $(TEST_DIR)/robust_runs --name top_robust --jobs 10000 $(ROBUST_SHARDS)
test-top_robust: $(addprefix robust-run-,$(ROBUST_SHARDS))

# Longer runs stay out of make test; make test-long runs them
LONG_TESTS := top_sizes_500
top_sizes_500_SEED := 19
top_sizes_500_JOBS := 500
top_sizes_500_TIMEOUT := 3600
ifneq ($(filter test-long $(addprefix test-,$(LONG_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(LONG_TESTS)
endif

$(foreach t,$(TOP_TESTS) $(LONG_TESTS),$(eval $(call top_test,$(t))))

.PHONY: test-long
test-long:
	@rm -f $(foreach t,$(LONG_TESTS),$(TEST_DIR)/$(t)/result)
	-@$(MAKE) --no-print-directory -k $(addprefix test-,$(LONG_TESTS))
	@$(PYTHON) dv/scripts/test_summary.py --dir $(TEST_DIR) --known dv/tests/known_issues.txt $(LONG_TESTS)

# Numeric checks whose jobs a script writes. The script runs the harness, which compares every job
# with the reference, and then judges the outputs and records in float64.
TOP_SCRIPT_TESTS := top_num_ul top_num_store top_num_dl top_accuracy
TESTS += $(TOP_SCRIPT_TESTS)
top_num_ul_KIND := py
top_num_ul_TOP := dv/scripts/top_numeric.py
top_num_ul_ARGS := ul --name top_num_ul --seed 21 --harness $(HARNESS_BIN)
top_num_store_KIND := py
top_num_store_TOP := dv/scripts/top_numeric.py
top_num_store_ARGS := store --name top_num_store --seed 24 --harness $(HARNESS_BIN)
top_num_dl_KIND := py
top_num_dl_TOP := dv/scripts/top_numeric.py
top_num_dl_ARGS := dl --name top_num_dl --seed 22 --harness $(HARNESS_BIN)
top_accuracy_KIND := py
top_accuracy_TOP := dv/scripts/top_accuracy.py
top_accuracy_ARGS := --name top_accuracy --seed 23 --channels 192 --harness $(HARNESS_BIN)
top_accuracy_TIMEOUT := 1200
$(addprefix test-,$(TOP_SCRIPT_TESTS)): $(HARNESS_BIN)

# Uplink layer gains at the edges of the egress multiply and rounding, with a downlink job alongside.
# The script also derives every expected output from the numerics recipe.
TESTS += top_gain
top_gain_KIND := py
top_gain_TOP := dv/scripts/top_gain.py
top_gain_ARGS := --name top_gain --seed 31 --harness $(HARNESS_BIN) --lib $(MODEL_LIB)
test-top_gain: $(HARNESS_BIN) $(MODEL_LIB)
