# Aborts, watchdog timeouts, cut and missing streams, stale beats and held outputs among random jobs of
# both directions. Batch b reseeds with the seed plus b, so a failing batch is named by its seed.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_robust_events
top_robust_events_SEED := 81
top_robust_events_TIMEOUT := 1800
$(eval $(call top_test,top_robust_events))

# ABORT swept cycle by cycle across the first RE of a job whose weights are ready
TESTS += top_abort_first_re
top_abort_first_re_SEED := 91
top_abort_first_re_TIMEOUT := 600
$(eval $(call top_test,top_abort_first_re))
