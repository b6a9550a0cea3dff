# Mutation runs, kept out of make test

# The rows of the units enabled in CI against their own tests, then the equivalence proofs of the
# rows that survive by design
.PHONY: mutants mutants-equiv mutants-sweep mutants-top
mutants:
	$(PYTHON) dv/scripts/mutants.py run --work $(BUILD)/mutants --jobs $(JOBS)
	$(MAKE) --no-print-directory mutants-equiv

mutants-equiv:
	$(PYTHON) dv/mutants/equiv/prove.py --work $(BUILD)/equiv --jobs $(JOBS)

# The exhaustive sweep of m047, a top-level row, kept out of mutants-equiv for its run time
mutants-sweep:
	$(PYTHON) dv/mutants/equiv/prove.py m047 --work $(BUILD)/equiv --jobs $(JOBS)

# The rows against the top-level tests, run by hand. Each row rebuilds the harness from its copy at
# a lower C++ optimization level, which halves the build and costs little run time.
MUTANT_ROWS ?= 2
MUTANT_BUILD_JOBS ?= 0
MUTANT_TEST_JOBS ?= 2
mutants-top:
	$(PYTHON) dv/scripts/mutants.py run --top --work $(BUILD)/mutants-top --jobs $(MUTANT_ROWS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --test-jobs $(MUTANT_TEST_JOBS)

# Top module and sources of one test, read by the mutation script for its build check
mutants-files-%:
	@echo '$($*_TOP);$(call test_files,$*)'

# The top-level tests of a copy, in the order of the test list so the short ones come first, then the
# structure, interface and user checks, the abort sweep, the script tests that run the harness, the
# column, diagonal, drop, abort and downlink column tests, the short resets and the ports around
# them, the random events, and the eight robustness shards with their total. Make stops starting
# tests after the first failure.
MUTANT_TOP_TESTS ?= $(TOP_TESTS) $(STRUCTURE_TESTS) $(IFACE_TESTS) $(VERIFY_TESTS) top_abort_first_re \
  top_num_ul top_num_store top_num_dl top_dl_direction top_accuracy top_gain top_column_stress \
  top_dlcol_own_diag top_drop_abort top_abort_stream $(DLCOL_TESTS) top_reset_short top_reset_ports \
  top_robust_events $(ROBUST_SHARDS) top_robust
.PHONY: mutants-top-tests mutants-top-run
mutants-top-tests:
	@echo '$(MUTANT_TOP_TESTS)'

mutants-top-run:
	@$(MAKE) --no-print-directory -j$(MUTANT_TEST_JOBS) \
	  HARNESS_OPT="OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0" \
	  VERILATOR_CXX_FLAGS="$(subst -j 0,-j $(MUTANT_BUILD_JOBS),$(VERILATOR_CXX_FLAGS))" \
	  $(addprefix test-,$(MUTANT_TOP_TESTS))
