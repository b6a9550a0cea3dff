# Top-level tests of the registered paths between units: dense queues, output hold-off, build grants
# between filter beats, zeroed and two-pass issues and swaps across a reset.
# This file must sort after top.mk, which defines the harness and top_test.

STRUCTURE_TESTS := top_pack_shapes top_backpressure_ul top_backpressure_dl top_grant_spacing \
  top_grant_spacing_dl top_issue_tags top_swap_reset
TESTS += $(STRUCTURE_TESTS)
top_pack_shapes_SEED := 41
top_backpressure_ul_SEED := 42
top_backpressure_dl_SEED := 43
top_grant_spacing_SEED := 44
top_grant_spacing_dl_SEED := 47
top_issue_tags_SEED := 45
top_swap_reset_SEED := 46

$(foreach t,$(STRUCTURE_TESTS),$(eval $(t)_TIMEOUT := 300)$(eval $(call top_test,$(t))))
