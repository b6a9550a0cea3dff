# Lalitpur-MIMO timing constraints, one clock at 360 MHz (ASAP7 time unit is 1 ps)

set clock_period 2778
set clock_port [get_ports i_clk]
create_clock -name core_clock -period $clock_period $clock_port

# Port delays are given against a virtual copy of the clock, which stands for the registers of
# the neighbouring blocks. After the clock tree is built, the layout gives it the latency of the
# tree at each corner, so a port path is not charged the whole insertion delay for hold.
create_clock -name port_clock -period $clock_period
set_clock_uncertainty -setup 60 [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold 20 [get_clocks {core_clock port_clock}]

# Port budgets
# Both sides of every port are assumed to be registered in the neighbouring block, which
# keeps 30% of the period outside. The minimum delays give the hold check a margin at the ports.
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min -20

set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock port_clock $inputs
set_input_delay -min $input_min -clock port_clock $inputs
set_output_delay -max $output_max -clock port_clock [all_outputs]
set_output_delay -min $output_min -clock port_clock [all_outputs]

# The synchronous reset fans out to every flop as a data input and has no buffer tree until
# placement has built one. We cut it here, and the layout lifts the cut before the clock tree
# (syn/pnr_reset.tcl), so setup and hold are checked on the buffered net.
set_false_path -from [get_ports i_rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
