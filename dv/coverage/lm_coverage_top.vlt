`verilator_config

// Replicated cells of the coverage build of the top
//
// The array cells, the FMA cores and the adder trees are instanced hundreds of times, and with their
// counters the build of the top did not finish in 50 minutes. We leave them out of this build only,
// and their lines are counted from their unit tests.
coverage_off -file "*/lm_array_cell.sv"
coverage_off -file "*/lm_fp32_fma.sv"
coverage_off -file "*/lm_gram_tree.sv"
