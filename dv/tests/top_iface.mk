# Interface rules at the ports of lm_top: the cycle of PSLVERR, o_irq after an IRQ_ENABLE write, two
# requests in one cycle, the H read that ends a cancelled job and the hold of the other direction's input.
# This file must sort after top.mk, which defines the harness and top_test.

IFACE_TESTS := top_apb_error_phase top_irq_enable top_same_cycle top_cancel_h_read top_other_direction \
  top_other_input_drop
TESTS += $(IFACE_TESTS)
top_apb_error_phase_SEED := 61
top_irq_enable_SEED := 62
top_same_cycle_SEED := 63
top_cancel_h_read_SEED := 64
top_other_direction_SEED := 65
top_other_input_drop_SEED := 66

$(foreach t,$(IFACE_TESTS),$(eval $(t)_TIMEOUT := 600)$(eval $(call top_test,$(t))))
