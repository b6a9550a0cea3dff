# Time the reset once placement has buffered it

unset_path_exceptions -from [get_ports i_rst_n]
puts "lm: reset i_rst_n timed from here on with the port budgets of the SDC"
