# Resets of one, two and several cycles in mid-traffic, each followed by an APB read and a stream beat
# in the first cycle out of reset and by an uplink and a downlink job that must match the model.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_reset_short
top_reset_short_SEED := 91
top_reset_short_TIMEOUT := 1200
$(eval $(call top_test,top_reset_short))

# The ports in and right after resets of 1 to 8 cycles dropped into traffic of both directions
TESTS += top_reset_ports
top_reset_ports_SEED := 92
top_reset_ports_TIMEOUT := 600
$(eval $(call top_test,top_reset_ports))
