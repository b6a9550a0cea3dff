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
