# Combinational paths from input ports to output ports of the units
#
# `make portpaths` lists every such path of every unit and fails if one has a path or a check
# cannot run; `make portpaths-<unit>` checks one unit. RAM wrappers are black boxes whose read data
# counts as registered. Outputs that leave logic rather than a flop are listed as well, without
# failing the check.

YOSYS ?= yosys
PORTPATH_DIR := $(BUILD)/portpaths
PORTPATH_UNITS := lm_regs_jobq lm_dma lm_seq lm_ingress lm_gram lm_chol lm_sfu lm_wbuild lm_wstore \
  lm_array_row lm_array_group lm_array lm_egress

.PHONY: portpaths $(addprefix portpaths-,$(PORTPATH_UNITS))
portpaths:
	@failed=""; \
	for unit in $(PORTPATH_UNITS); do \
	  $(MAKE) --no-print-directory portpaths-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "portpaths FAILED:$$failed"; exit 1; fi; \
	echo "portpaths passed: $(words $(PORTPATH_UNITS)) units"

define portpath_rule
portpaths-$(1):
	@echo "portpaths $(1)"
	@$(PYTHON) dv/scripts/port_paths.py $(1) --rtl rtl --work $(PORTPATH_DIR) --yosys $(YOSYS)
endef
$(foreach u,$(PORTPATH_UNITS),$(eval $(call portpath_rule,$(u))))
