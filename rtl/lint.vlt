`verilator_config

// Packages hold constants shared by all units, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"
