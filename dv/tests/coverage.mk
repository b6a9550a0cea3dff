# Line and branch coverage of the RTL
#
# `make coverage` runs every sv test and every top-level test once more in Verilator with coverage
# compiled in, merges the counts and fails below COVERAGE_MIN percent of the RTL's lines or branches.
# It is not part of `make test`.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_WRITER := dv/coverage/lm_coverage_write.sv dv/coverage/lm_coverage_write.cpp

# Every test of the top-level harness, whose build takes longest, then every sv test
coverage_top_tests = $(foreach t,$(TESTS),$(if $(filter $(HARNESS_BIN),$($(t)_HARNESS)),$(t)))
coverage_tests = $(coverage_top_tests) $(foreach t,$(TESTS),$(if $(filter sv,$($(t)_KIND)),$(t)))

# The tests run through their own rules in a second make that points the test folder and the harness
# into build/coverage/ and adds the coverage options. The harness gets a bound module whose final
# block writes the counts, because the harness itself never writes them. TEST_DIR and the test name
# are escaped in the run flags so that each test rule fills in its own folder.
COVERAGE_MAKE = $(MAKE) --no-print-directory -k -j$(JOBS) SIM=verilator \
  TEST_DIR=$(COVERAGE_DIR)/run \
  HARNESS_DIR=$(COVERAGE_DIR)/harness \
  HARNESS_SOURCES="$(HARNESS_SOURCES) $(COVERAGE_WRITER)" \
  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS)" \
  VERILATOR_SIM_RUN_FLAGS="$(VERILATOR_SIM_RUN_FLAGS) +verilator+coverage+file+\$$(TEST_DIR)/\$$(1)/coverage.dat" \
  VERILATOR_CXX_FLAGS="$(VERILATOR_CXX_FLAGS) $(COVERAGE_FLAGS)"

.PHONY: coverage coverage-run coverage-report
coverage: coverage-run
	@$(MAKE) --no-print-directory coverage-report

# A failed test still counts, but a test without coverage data means a build or a run broke
coverage-run:
	@rm -rf $(COVERAGE_DIR)/run && mkdir -p $(COVERAGE_DIR)
	@echo "coverage: $(words $(coverage_tests)) tests"
	-@$(COVERAGE_MAKE) $(addprefix test-,$(coverage_tests))

coverage-report:
	@$(PYTHON) dv/coverage/coverage_report.py --dir $(COVERAGE_DIR) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --min $(COVERAGE_MIN) $(strip $(coverage_tests))
