// The probe testbench at the H store latency that the probe sees inside lm_wbuild

module tb_lm_wbuild_probe_trip;

  tb_lm_wbuild_probe #(.READ_LAT(lm_wbuild_pkg::HRD_TRIP)) u_tb ();

endmodule
