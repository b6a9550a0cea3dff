# Downlink blocks whose spread test depends on their own Gram diagonal, between uplink blocks,
# retried blocks and aborted jobs.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_dlcol_own_diag
top_dlcol_own_diag_SEED := 41
top_dlcol_own_diag_TIMEOUT := 600
$(eval $(call top_test,top_dlcol_own_diag))
