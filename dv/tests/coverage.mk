# Line and branch coverage of the RTL
#
# `make coverage` runs every sv test and every top-level test once more in Verilator with coverage
# compiled in, merges the counts and fails when a unit is below COVERAGE_MIN percent of its lines or
# of its branches. It is not part of `make test`.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_WRITER := dv/coverage/lm_coverage_write.sv dv/coverage/lm_coverage_write.cpp
COVERAGE_BUILD_JOBS ?= 0

# The top is built once for all its tests, with its replicated cells left out of the counts and its
# C++ at -O1 and -O0. Those cells are counted in their unit tests. With all cells counted the build
# did not finish in 50 minutes, and this one takes a few, while the tests run about twice as long.
COVERAGE_TOP_CONFIG := dv/coverage/lm_coverage_top.vlt
COVERAGE_HARNESS_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
coverage_jobs = $(subst -j 0,-j $(COVERAGE_BUILD_JOBS),$(1))

# The robustness shards repeat one kind of job with other seeds, so the first one is enough here
COVERAGE_SKIP ?= $(filter-out top_robust_shard0,$(filter top_robust_shard%,$(TESTS)))

# Every test of the top-level harness, whose build takes longest, then every sv test. The script tests
# below run the harness once each, so its counts land in their own folder like those of the others.
COVERAGE_SCRIPT_TESTS := top_num_ul top_num_store top_num_dl top_accuracy top_gain
coverage_top_tests = $(foreach t,$(filter-out $(COVERAGE_SKIP),$(TESTS)),$(if $(filter $(HARNESS_BIN),$($(t)_HARNESS)),$(t))) \
  $(filter $(COVERAGE_SCRIPT_TESTS),$(TESTS))
coverage_tests = $(coverage_top_tests) $(foreach t,$(TESTS),$(if $(filter sv,$($(t)_KIND)),$(t)))

# The tests run through their own rules in a second make that points the test folder and the harness
# into build/coverage/ and adds the coverage options. The harness gets a bound module whose final
# block writes the counts, because the harness itself never writes them. TEST_DIR and the test name
# are escaped in the run flags so that each test rule fills in its own folder.
COVERAGE_MAKE = $(MAKE) --no-print-directory -k -j$(JOBS) SIM=verilator \
  TEST_DIR=$(COVERAGE_DIR)/run \
  HARNESS_DIR=$(COVERAGE_DIR)/harness \
  HARNESS_SOURCES="$(HARNESS_SOURCES) $(COVERAGE_WRITER) $(COVERAGE_TOP_CONFIG)" \
  HARNESS_OPT="$(COVERAGE_HARNESS_OPT)" \
  VERILATOR_SIM_FLAGS="$(call coverage_jobs,$(VERILATOR_SIM_FLAGS)) $(COVERAGE_FLAGS)" \
  VERILATOR_SIM_RUN_FLAGS="$(VERILATOR_SIM_RUN_FLAGS) +verilator+coverage+file+\$$(TEST_DIR)/\$$(1)/coverage.dat" \
  VERILATOR_CXX_FLAGS="$(call coverage_jobs,$(VERILATOR_CXX_FLAGS)) $(COVERAGE_FLAGS)"

.PHONY: coverage coverage-run coverage-report
coverage: coverage-run
	@$(MAKE) --no-print-directory coverage-report

# A failed test still counts, but a test without coverage data means a build or a run broke.
# COVERAGE_TESTS can name a part of the tests, for example to spread them over two make runs before
# one coverage-report over all of them.
COVERAGE_TESTS ?= $(coverage_tests)
coverage-run:
	@rm -rf $(addprefix $(COVERAGE_DIR)/run/,$(COVERAGE_TESTS)) && mkdir -p $(COVERAGE_DIR)/run
	@echo "coverage: $(words $(COVERAGE_TESTS)) tests"
	-@$(COVERAGE_MAKE) $(addprefix test-,$(COVERAGE_TESTS))

coverage-report:
	@$(PYTHON) dv/coverage/coverage_report.py --dir $(COVERAGE_DIR) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --min $(COVERAGE_MIN) $(strip $(coverage_tests))
