# Second hold repair after global routing, with the buffer allowance of LM_HOLD_BUFFER_PERCENT

# As after the clock tree, the flow's own repair stops at 20 % of the instance count in new
# buffers, and in the array that limit was reached with port paths still short of the margin.
# The new buffers are placed and their nets routed again, as the flow does after its repair.
if { ![info exists ::env(LM_HOLD_BUFFER_PERCENT)] || $::env(LM_HOLD_BUFFER_PERCENT) eq "" } {
  error "lm: LM_HOLD_BUFFER_PERCENT must be set where syn/pnr_hold_grt.tcl is the post-route hook"
}
set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

estimate_parasitics -global_routing
puts "lm: hold repair after global routing with up to $::env(LM_HOLD_BUFFER_PERCENT) % buffers"
global_route -start_incremental
repair_timing -hold -hold_margin $hold_margin \
  -max_buffer_percent $::env(LM_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
global_route -end_incremental
check_placement -verbose
estimate_parasitics -global_routing
