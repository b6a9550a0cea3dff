# Aborts that end a job's stream at once, with the watchdog off: a job whose stream never comes, one
# cut inside an uplink RE, one aborted in the queue, late streams of aborted jobs among beats of ended
# jobs, and the jobs behind them against a run without the abort.
# This file must sort after top.mk, which defines the harness.

TESTS += top_abort_stream
top_abort_stream_KIND := cxxrun
top_abort_stream_HARNESS := $(HARNESS_BIN)
top_abort_stream_ARGS := --test top_abort_stream --seed 101
top_abort_stream_TIMEOUT := 600
test-top_abort_stream: $(HARNESS_BIN)
