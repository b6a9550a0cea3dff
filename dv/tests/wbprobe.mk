# Exact uplink measurement of the weight build

WBPROBE_RTL := rtl/lm_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_gram_tree.sv \
  rtl/lm_wbuild_probe_sums.sv rtl/lm_wbuild_probe.sv

TESTS += wbprobe_random
wbprobe_random_KIND := sv
wbprobe_random_TOP := tb_lm_wbuild_probe
wbprobe_random_FILES := $(WBPROBE_RTL) dv/tb/tb_lm_wbuild_probe.sv
wbprobe_random_ARGS := +seed=1 +name=wbprobe_random

TESTS += wbprobe_macros
wbprobe_macros_KIND := sv
wbprobe_macros_TOP := tb_lm_wbuild_probe
wbprobe_macros_FILES := dv/tb/lm_macros.f $(WBPROBE_RTL) dv/tb/tb_lm_wbuild_probe.sv
wbprobe_macros_ARGS := +seed=2 +name=wbprobe_macros

TESTS += wbprobe_throughput
wbprobe_throughput_KIND := sv
wbprobe_throughput_TOP := tb_lm_wbuild_probe
wbprobe_throughput_FILES := $(WBPROBE_RTL) dv/tb/tb_lm_wbuild_probe.sv
wbprobe_throughput_ARGS := +seed=1 +throughput +name=wbprobe_throughput

# The same tests at READ_LAT = HRD_TRIP, the latency of the registered H store port in lm_wbuild
WBPROBE_TRIP_TB := rtl/lm_wbuild_pkg.sv dv/tb/tb_lm_wbuild_probe.sv dv/tb/tb_lm_wbuild_probe_trip.sv

TESTS += wbprobe_trip_random
wbprobe_trip_random_KIND := sv
wbprobe_trip_random_TOP := tb_lm_wbuild_probe_trip
wbprobe_trip_random_FILES := $(WBPROBE_RTL) $(WBPROBE_TRIP_TB)
wbprobe_trip_random_ARGS := +seed=3 +name=wbprobe_trip_random

TESTS += wbprobe_trip_macros
wbprobe_trip_macros_KIND := sv
wbprobe_trip_macros_TOP := tb_lm_wbuild_probe_trip
wbprobe_trip_macros_FILES := dv/tb/lm_macros.f $(WBPROBE_RTL) $(WBPROBE_TRIP_TB)
wbprobe_trip_macros_ARGS := +seed=4 +name=wbprobe_trip_macros

TESTS += wbprobe_trip_rate
wbprobe_trip_rate_KIND := sv
wbprobe_trip_rate_TOP := tb_lm_wbuild_probe_trip
wbprobe_trip_rate_FILES := $(WBPROBE_RTL) $(WBPROBE_TRIP_TB)
wbprobe_trip_rate_ARGS := +seed=1 +throughput +name=wbprobe_trip_rate
