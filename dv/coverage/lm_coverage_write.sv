// Coverage dump for the C++ top-level testbench

module lm_coverage_write;

  import "DPI-C" function void lm_coverage_write_file();

  // The testbench calls final() on every exit, failures included, but never writes the counts itself
  final lm_coverage_write_file();

endmodule

bind lm_top lm_coverage_write u_coverage_write ();
