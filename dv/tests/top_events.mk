# Aborts, watchdog timeouts, cut and missing streams, stale beats and held outputs among random jobs of
# both directions. Batch b reseeds with the seed plus b, so a failing batch is named by its seed.
# This file must sort after top.mk, which defines the harness.

TESTS += top_robust_events
top_robust_events_KIND := cxxrun
top_robust_events_HARNESS := $(HARNESS_BIN)
top_robust_events_SEED := 81
top_robust_events_ARGS := --test top_robust_events --seed $(top_robust_events_SEED)
top_robust_events_TIMEOUT := 1800
test-top_robust_events: $(HARNESS_BIN)

# ABORT swept cycle by cycle across the first RE of a job whose weights are ready
TESTS += top_abort_first_re
top_abort_first_re_KIND := cxxrun
top_abort_first_re_HARNESS := $(HARNESS_BIN)
top_abort_first_re_ARGS := --test top_abort_first_re --seed 91
top_abort_first_re_TIMEOUT := 600
test-top_abort_first_re: $(HARNESS_BIN)
