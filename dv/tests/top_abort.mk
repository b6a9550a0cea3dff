# Aborts that end a job's stream at once, with the watchdog off: a job whose stream never comes, one
# cut inside an uplink RE, one aborted in the queue, late streams of aborted jobs among beats of ended
# jobs, and the jobs behind them against a run without the abort.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_abort_stream
top_abort_stream_SEED := 101
top_abort_stream_TIMEOUT := 600
$(eval $(call top_test,top_abort_stream))
