# Dropped-beat records of the two inputs around an abort, a watchdog timeout and a change of direction.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_drop_abort
top_drop_abort_SEED := 71
top_drop_abort_TIMEOUT := 600
$(eval $(call top_test,top_drop_abort))
