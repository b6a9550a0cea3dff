# Checks of what a user of the block relies on: the register header against the interface chapter,
# narrow frequency blocks with the input backed up, APB write strobes, beats with no job waiting, a
# full descriptor ring with fetch held by CTRL.ENABLE, ignored descriptor bits, and the watchdog's
# timeout cycle and restart.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += regs_header
regs_header_KIND := py
regs_header_TOP := dv/scripts/regs_header.py
regs_header_ARGS := --name regs_header --doc doc/interface.rst --header sw/include/lm_regs.h \
  --work $(TEST_DIR)/regs_header

VERIFY_TESTS := top_narrow_blocks top_apb_strobes top_idle_drop top_ring_control \
  top_desc_garbage top_watchdog_cycle top_watchdog_late
TESTS += $(VERIFY_TESTS)
top_narrow_blocks_SEED := 51
top_narrow_blocks_TIMEOUT := 900
top_apb_strobes_SEED := 52
top_apb_strobes_TIMEOUT := 300
top_idle_drop_SEED := 53
top_idle_drop_TIMEOUT := 300
top_ring_control_SEED := 54
top_ring_control_TIMEOUT := 300
top_desc_garbage_SEED := 55
top_desc_garbage_TIMEOUT := 300
top_watchdog_cycle_SEED := 56
top_watchdog_cycle_TIMEOUT := 600
top_watchdog_late_SEED := 57
top_watchdog_late_TIMEOUT := 600

$(foreach t,$(VERIFY_TESTS),$(eval $(call top_test,$(t))))
