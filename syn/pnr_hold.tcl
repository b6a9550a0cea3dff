# Second hold repair after the clock tree, with the buffer allowance of LM_HOLD_BUFFER_PERCENT

# The flow's own repair stops at 20 % of the instance count in new buffers. In units with
# thousands of port bits that can be reached before every port path is padded, because each
# bit that misses needs buffers of its own. Reaching the larger limit is an error, so a unit
# that needs even more stops in the clock tree stage.
if { ![info exists ::env(LM_HOLD_BUFFER_PERCENT)] || $::env(LM_HOLD_BUFFER_PERCENT) eq "" } {
  error "lm: LM_HOLD_BUFFER_PERCENT must be set where syn/pnr_hold.tcl is the post-CTS hook"
}
set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

estimate_parasitics -placement
puts "lm: hold repair again with up to $::env(LM_HOLD_BUFFER_PERCENT) % buffers"
repair_timing -hold -hold_margin $hold_margin \
  -max_buffer_percent $::env(LM_HOLD_BUFFER_PERCENT) -verbose

detailed_placement
check_placement -verbose
