# Downlink blocks whose spread test depends on their own Gram diagonal, between uplink blocks,
# retried blocks and aborted jobs. This file must sort after top.mk, which defines the harness.

TESTS += top_dlcol_own_diag
top_dlcol_own_diag_KIND := cxxrun
top_dlcol_own_diag_HARNESS := $(HARNESS_BIN)
top_dlcol_own_diag_ARGS := --test top_dlcol_own_diag --seed 41
top_dlcol_own_diag_TIMEOUT := 600
test-top_dlcol_own_diag: $(HARNESS_BIN)
