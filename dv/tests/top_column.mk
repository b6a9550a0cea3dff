# Traffic on the array column that the other top tests do not combine, with every job bit-exact
# against the model: uplink 64x16 at line rate (0 input stall cycles) while its later time blocks and
# the next jobs of both directions are built; a fixed and a random queue of twelve jobs alternating
# direction at full rate, with M = 8 to 64 and K = 1 to 16, so row drains and column-pair drains,
# loads and swaps run beside filter beats; and downlink visits bound by their loads, two-pass REs
# included, timed at 41 cycles like the uplink ones of top_narrow_blocks. Neighbouring blocks differ
# by about three binades, so a word or gain of the wrong set shows.
# This file must sort after top.mk, which defines the harness and top_test.

TESTS += top_column_stress
top_column_stress_SEED := 71
top_column_stress_TIMEOUT := 600
$(eval $(call top_test,top_column_stress))
