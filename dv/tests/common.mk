# Test registration and run rules
#
# A unit's fragment dv/tests/<unit>.mk registers each test like this:
#
#   TESTS += fifo_basic
#   fifo_basic_KIND := sv          sv (testbench in the simulator), cxx (Verilator C++ harness), py, or
#                                  cxxrun (a harness binary that several tests share, see below)
#   fifo_basic_TOP := tb_lm_fifo   top module, or the script for py
#   fifo_basic_FILES := rtl/lm_pkg.sv rtl/lm_fifo.sv dv/tb/tb_lm_fifo.sv
#   fifo_basic_CSRC :=             DPI-C sources (sv) or the harness (cxx)
#   fifo_basic_ARGS := +seed=1     plusargs or command line
#   fifo_basic_CFLAGS :=           extra C++ flags, such as -Idv/model
#   fifo_basic_TIMEOUT := 600      optional wall-clock limit in seconds
#
# A cxxrun test names its binary in <name>_HARNESS and runs it with ARGS. The fragment that registers the
# test provides the rule that builds the binary and makes test-<name> depend on it, so make builds it once
# for all the tests that share it.
#
# FILES are in compile order and an entry ending in .f is read as a file list (-f, paths from the
# repository root). Every test runs from the repository root with LM_TEST_DIR naming its own folder
# build/test/<name>/, where it may write files. Under the simulator only -I flags of CFLAGS apply.

TEST_TIMEOUT ?= 900
VERILATOR ?= verilator

# COVERAGE=yes compiles line, branch and cover-property counters into every Verilator build, and each
# sv test run in Verilator writes its counts to coverage.dat in its folder (see coverage.mk)
COVERAGE ?=
coverage_on = $(filter yes,$(COVERAGE))
COVERAGE_FLAGS := --coverage-line --coverage-user

# Verilator builds of testbenches start every register from a random value
VERILATOR_SIM_JOBS ?= 0
VERILATOR_SIM_OPT ?= -O2
VERILATOR_SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(VERILATOR_SIM_JOBS) \
  $(if $(coverage_on),$(COVERAGE_FLAGS))
VERILATOR_SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1
VERILATOR_CXX_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -j 0 \
  $(if $(coverage_on),$(COVERAGE_FLAGS))

# sv tests with the same top, sources, C sources and C flags share one Verilator build, in its first
# test's name under VERILATOR_BUILD_DIR
VERILATOR_BUILD_DIR = $(BUILD)/verilator
empty :=
space := $(empty) $(empty)
sv_tests = $(foreach t,$(TESTS),$(if $(filter sv,$($(t)_KIND)),$(t)))
sv_build_key = $(subst $(space),:,$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_CSRC) $($(1)_CFLAGS)))
sv_build_owner = $(firstword $(foreach u,$(sv_tests),$(if $(filter $(call sv_build_key,$(1)),$(call sv_build_key,$(u))),$(u))))
sv_build_sharers = $(foreach u,$(sv_tests),$(if $(filter $(call sv_build_key,$(1)),$(call sv_build_key,$(u))),$(u)))

test_files = $(foreach f,$($(1)_FILES),$(if $(filter %.f,$(f)),-f $(f),$(f)))
test_cflags = $(patsubst -I%,-I$(CURDIR)/%,$($(1)_CFLAGS))
test_c_includes = $(patsubst -I%,--c-include %,$(filter -I%,$($(1)_CFLAGS)))
test_timeout = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))

# Build and run commands per kind; each runs in a subshell whose output goes to the log.
test_cmd_sv_simulator = \
  $(if $(filter-out -I%,$($(1)_CFLAGS)),echo "CFLAGS other than -I are not supported by the simulator: $($(1)_CFLAGS)" && false,\
  timeout $(call test_timeout,$(1)) $(SIM_RUN) $(call test_files,$(1)) $($(1)_CSRC) $(call test_c_includes,$(1)) \
    --top $($(1)_TOP) $($(1)_ARGS))

sv_build_cmd = \
  $(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module $($(1)_TOP) --Mdir $(VERILATOR_BUILD_DIR)/$(1)/obj -o sim \
    -CFLAGS "$(strip $(VERILATOR_SIM_OPT) $(call test_cflags,$(1)))" $(call test_files,$(1)) $(abspath $($(1)_CSRC))

test_cmd_sv_verilator = \
  test -x $(VERILATOR_BUILD_DIR)/$(call sv_build_owner,$(1))/obj/sim \
  || { cat $(VERILATOR_BUILD_DIR)/$(call sv_build_owner,$(1))/build.log; echo "Verilator build failed"; false; } ; \
  timeout $(call test_timeout,$(1)) $(VERILATOR_BUILD_DIR)/$(call sv_build_owner,$(1))/obj/sim $(VERILATOR_SIM_RUN_FLAGS) \
    $(if $(coverage_on),+verilator+coverage+file+$(TEST_DIR)/$(1)/coverage.dat) $($(1)_ARGS)

test_cmd_cxx = \
  $(VERILATOR) $(VERILATOR_CXX_FLAGS) --top-module $($(1)_TOP) --Mdir $(TEST_DIR)/$(1)/obj -o harness \
    -CFLAGS "-O2 $(call test_cflags,$(1))" $(call test_files,$(1)) $(abspath $($(1)_CSRC)) \
    > $(TEST_DIR)/$(1)/build.log 2>&1 \
  || { cat $(TEST_DIR)/$(1)/build.log; false; } ; \
  timeout $(call test_timeout,$(1)) $(TEST_DIR)/$(1)/obj/harness $($(1)_ARGS)

test_cmd_cxxrun = \
  test -x $($(1)_HARNESS) || { echo "harness $($(1)_HARNESS) was not built"; false; } ; \
  timeout $(call test_timeout,$(1)) $($(1)_HARNESS) $($(1)_ARGS)

test_cmd_py = timeout $(call test_timeout,$(1)) $(PYTHON) $($(1)_TOP) $($(1)_ARGS)

test_cmd = $(strip $(if $(filter sv,$($(1)_KIND)),$(if $(filter verilator,$(SIM)),$(call test_cmd_sv_verilator,$(1)),$(call test_cmd_sv_simulator,$(1))),\
  $(if $(filter cxx,$($(1)_KIND)),$(call test_cmd_cxx,$(1)),\
  $(if $(filter cxxrun,$($(1)_KIND)),$(call test_cmd_cxxrun,$(1)),\
  $(if $(filter py,$($(1)_KIND)),$(call test_cmd_py,$(1)),echo "unknown KIND '$($(1)_KIND)' of test $(1)" && false)))))

# One test: the result is PASS only with exit status 0 and the pass line in the log. Under SIM=verilator
# an sv test also depends on its shared build, whose rule always succeeds and leaves no binary when the
# build fails, so that each of its tests fails with the build log. The precompiled headers of a build
# are deleted after it, because they take up to 180 MB a build and the binary does not need them.
define test_rule
ifeq ($(SIM)-$($(1)_KIND),verilator-sv)
test-$(1): sv-build-$(call sv_build_owner,$(1))
ifeq ($(1),$(call sv_build_owner,$(1)))
.PHONY: sv-build-$(1)
sv-build-$(1):
	@rm -rf $(VERILATOR_BUILD_DIR)/$(1) && mkdir -p $(VERILATOR_BUILD_DIR)/$(1)
	@echo "build $($(1)_TOP) in Verilator for $(strip $(call sv_build_sharers,$(1)))"
	@$(call sv_build_cmd,$(1)) > $(VERILATOR_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { rm -f $(VERILATOR_BUILD_DIR)/$(1)/obj/sim; echo "build of $($(1)_TOP) FAILED, log $(VERILATOR_BUILD_DIR)/$(1)/build.log"; }
	@rm -f $(VERILATOR_BUILD_DIR)/$(1)/obj/*.gch
endif
endif
.PHONY: test-$(1)
test-$(1):
	@rm -rf $(TEST_DIR)/$(1) && mkdir -p $(TEST_DIR)/$(1)
	@echo "test $(1) ($($(1)_KIND)$(if $(filter sv,$($(1)_KIND)), $(SIM)))"
	@set -o pipefail; ( set -e; export LM_TEST_DIR=$(TEST_DIR)/$(1); $(call test_cmd,$(1)) ) </dev/null \
	  > $(TEST_DIR)/$(1)/log 2>&1; echo $$$$? > $(TEST_DIR)/$(1)/exit_code; \
	if [ "$$$$(cat $(TEST_DIR)/$(1)/exit_code)" = 0 ] && grep -qx 'TEST PASSED $(1)' $(TEST_DIR)/$(1)/log; then \
	  echo PASS > $(TEST_DIR)/$(1)/result; \
	else \
	  echo FAIL > $(TEST_DIR)/$(1)/result; \
	  echo "test $(1) FAILED (exit $$$$(cat $(TEST_DIR)/$(1)/exit_code)), log $(TEST_DIR)/$(1)/log"; \
	  tail -n 20 $(TEST_DIR)/$(1)/log; exit 1; \
	fi
endef
