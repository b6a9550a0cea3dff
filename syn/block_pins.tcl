# Pin edges of a unit that is laid out as a block
# Inputs and outputs go to the edges named by LM_INPUT_EDGE and LM_OUTPUT_EDGE (left, right, top
# or bottom), so the parent can reach each group from the channel beside that edge.
foreach {direction variable} {input LM_INPUT_EDGE output LM_OUTPUT_EDGE} {
  if { [info exists ::env($variable)] && $::env($variable) ne "" } {
    set_io_pin_constraint -direction $direction -region $::env($variable):*
  }
}
