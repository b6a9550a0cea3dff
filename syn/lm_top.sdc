# Lalitpur-MIMO timing constraints, one clock at 360 MHz (ASAP7 time unit is 1 ps)

set clock_period 2778
set clock_port [get_ports i_clk]
create_clock -name core_clock -period $clock_period $clock_port
set_clock_uncertainty -setup 60 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Port budgets
# Both sides of every port are assumed to be registered in the neighbouring block, which
# keeps 30% of the period outside. The minimum delays give the hold check a margin at the ports.
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min -20

# The reset is synchronous and reaches the design as an ordinary data input, so it is timed
# with the same budgets and no ideal network is declared for it.
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
