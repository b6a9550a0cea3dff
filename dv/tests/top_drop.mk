# Dropped-beat records of the two inputs around an abort, a watchdog timeout and a change of direction.
# This file must sort after top.mk, which defines the harness.

TESTS += top_drop_abort
top_drop_abort_KIND := cxxrun
top_drop_abort_HARNESS := $(HARNESS_BIN)
top_drop_abort_ARGS := --test top_drop_abort --seed 71
top_drop_abort_TIMEOUT := 600
test-top_drop_abort: $(HARNESS_BIN)
