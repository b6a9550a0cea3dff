# Weight build

WBUILD_RTL := rtl/lm_pkg.sv rtl/lm_wbuild_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv \
  rtl/lm_fp32_fma.sv rtl/lm_sfu_table.sv rtl/lm_sfu.sv rtl/lm_wbuild_cvt.sv \
  rtl/lm_wbuild_lane.sv rtl/lm_wbuild_input.sv rtl/lm_wbuild_post.sv rtl/lm_wbuild_factor_cvt.sv \
  rtl/lm_wbuild_energy.sv \
  rtl/lm_wbuild_factor.sv rtl/lm_gram_tree.sv rtl/lm_wbuild_probe_sums.sv rtl/lm_wbuild_probe.sv rtl/lm_wbuild_row.sv rtl/lm_wbuild_drain.sv \
  rtl/lm_wbuild_build.sv rtl/lm_wbuild_hold.sv rtl/lm_wbuild_measure.sv rtl/lm_wbuild_scale.sv \
  rtl/lm_wbuild_exit.sv rtl/lm_wbuild.sv

TESTS += wbuild_random
wbuild_random_KIND := sv
wbuild_random_TOP := tb_lm_wbuild
wbuild_random_FILES := $(WBUILD_RTL) dv/tb/tb_lm_wbuild.sv
wbuild_random_CSRC := dv/tb/tb_lm_wbuild_dpi.cpp dv/model/lm_model.cpp
wbuild_random_CFLAGS := -Idv/model
wbuild_random_ARGS := +seed=1 +name=wbuild_random
wbuild_random_TIMEOUT := 1800
