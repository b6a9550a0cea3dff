# Line and branch coverage of the RTL

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_POINTS := dv/coverage/cover_points.txt
COVERAGE_WRITER := dv/coverage/lm_coverage_write.sv dv/coverage/lm_coverage_write.cpp
COVERAGE_BUILD_JOBS ?= 2

# The top is built once for all its tests, with its replicated cells left out of the counts and its
# C++ at -O1 and -O0. Those cells are counted in their unit tests. With all cells counted the build
# did not finish in 50 minutes.
COVERAGE_TOP_CONFIG := dv/coverage/lm_coverage_top.vlt
COVERAGE_HARNESS_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
coverage_harness = COVERAGE=yes HARNESS_DIR=$(COVERAGE_DIR)/harness \
  HARNESS_SOURCES="$(HARNESS_SOURCES) $(COVERAGE_WRITER) $(COVERAGE_TOP_CONFIG)" HARNESS_OPT="$(COVERAGE_HARNESS_OPT)"

# Counted tests: every test that runs the top-level harness, whether it names it as its binary or
# passes it to a script, and every sv test. The robustness shards repeat one kind of job with other
# seeds, so the first one is enough.
COVERAGE_SKIP ?= $(filter-out top_robust_shard0,$(filter top_robust_shard%,$(TESTS)))
coverage_top_tests = $(filter-out $(COVERAGE_SKIP),$(foreach t,$(TESTS),\
  $(if $(or $(filter $(HARNESS_BIN),$($(t)_HARNESS)),$(findstring $(HARNESS_BIN),$($(t)_ARGS))),$(t))))
coverage_unit_tests = $(sv_tests)

# The sv tests run in Verilator in a build folder of their own, so that they share no generated file
# with the runs of make test. Their C++ is compiled at -O0, which took the 43 builds and runs from
# 5,430 CPU seconds at -O2 to 1,225, because every unit test runs in seconds.
COVERAGE_UNITS := $(COVERAGE_DIR)/units
COVERAGE_SIM_OPT := -O0
coverage_units_make = $(MAKE) --no-print-directory -k BUILD=$(COVERAGE_UNITS) PYTHON=$(PYTHON) SIM=verilator \
  COVERAGE=yes VERILATOR_SIM_JOBS=$(COVERAGE_BUILD_JOBS) VERILATOR_SIM_OPT=$(COVERAGE_SIM_OPT)

.PHONY: coverage coverage-units coverage-report
coverage-units:
	@rm -rf $(COVERAGE_UNITS)/test $(COVERAGE_UNITS)/verilator
	@echo "coverage: $(words $(coverage_unit_tests)) sv tests in Verilator"
	@$(coverage_units_make) $(addprefix test-,$(coverage_unit_tests))

# Run as `make test coverage`, make test runs the harness tests on the coverage build of the top and
# starts the Verilator runs of the sv tests beside its own, and coverage only reports. Run alone, it
# runs the counted tests itself.
ifneq ($(filter test,$(MAKECMDGOALS)),)
COVERAGE_WITH_TEST = $(if $(filter coverage,$(MAKECMDGOALS)),$(coverage_harness) harness coverage-units)
coverage: test
	@$(MAKE) --no-print-directory coverage-report
else
coverage:
	@rm -rf $(addprefix $(TEST_DIR)/,$(coverage_top_tests))
	@echo "coverage: $(words $(coverage_top_tests)) tests of the top-level harness"
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(coverage_harness) harness coverage-units $(addprefix test-,$(coverage_top_tests))
	@$(MAKE) --no-print-directory coverage-report
endif

coverage-report:
	@$(PYTHON) dv/coverage/coverage_report.py --out $(COVERAGE_DIR) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --points $(COVERAGE_POINTS) --known dv/tests/known_issues.txt --min $(COVERAGE_MIN) \
	  --objects $(COVERAGE_DIR)/harness/obj $(COVERAGE_UNITS)/verilator \
	  --tests $(addprefix $(TEST_DIR)/,$(coverage_top_tests)) $(addprefix $(COVERAGE_UNITS)/test/,$(coverage_unit_tests))
