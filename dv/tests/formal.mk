# Formal proofs and the simulation runs of their properties
#
# `make formal` runs every proof in dv/formal/ and fails unless each task of each proof passes. It
# is not part of `make test`. The concurrent forms of the proved properties run as ordinary tests.

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := lm_regs_jobq lm_wstore

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal passed: $(words $^) proofs"

# Every task must end in PASS. A failed, unknown, timed-out or missing status fails the target.
define formal_rule
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@echo "formal $(1)"
	@rm -rf $(FORMAL_DIR)/$(1)_*
	@$(SBY) -f --prefix $(FORMAL_DIR)/$(1) dv/formal/$(1).sby > $(FORMAL_DIR)/$(1).log 2>&1 \
	  || { grep -v "Copy '" $(FORMAL_DIR)/$(1).log | tail -n 30; \
	       cat $(FORMAL_DIR)/$(1)_*/model/design.log 2>/dev/null | grep -A3 "error:"; \
	       echo "formal FAILED: $(1)"; exit 1; }
	@for task in $$$$($(SBY) --dumptasks dv/formal/$(1).sby); do \
	  status=$$$$(cat $(FORMAL_DIR)/$(1)_$$$$task/status 2>/dev/null); \
	  case "$$$$status" in PASS*) echo "  $(1) $$$$task: $$$$status";; \
	    *) echo "formal FAILED: $(1) $$$$task: $$$${status:-no status}"; exit 1;; esac; \
	done
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(p))))

# Concurrent SVA checkers bound into the unit testbenches
TESTS += regs_jobq_sva
regs_jobq_sva_KIND := sv
regs_jobq_sva_TOP := tb_lm_regs_jobq
regs_jobq_sva_FILES := rtl/lm_pkg.sv rtl/lm_regs_pkg.sv rtl/lm_regs_jobq_decode.sv rtl/lm_regs_jobq_counters.sv rtl/lm_regs_jobq_irq.sv rtl/lm_regs_jobq_apb.sv rtl/lm_regs_jobq.sv dv/formal/lm_regs_jobq_shadow.sv dv/formal/lm_regs_jobq_sva.sv dv/tb/tb_lm_regs_jobq.sv
regs_jobq_sva_ARGS := +seed=2 +name=regs_jobq_sva

TESTS += wstore_sva
wstore_sva_KIND := sv
wstore_sva_TOP := tb_lm_wstore_sva
wstore_sva_FILES := rtl/lm_pkg.sv rtl/lm_ram_sp.sv rtl/lm_wstore.sv dv/formal/lm_wstore_sva.sv dv/formal/tb_lm_wstore_sva.sv
wstore_sva_ARGS := +name=wstore_sva
