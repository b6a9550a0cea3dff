# Post-processing of the weight build

WBPOST_RTL := rtl/lm_pkg.sv rtl/lm_wbuild_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fp32_fma.sv \
  rtl/lm_sfu_table.sv rtl/lm_sfu.sv rtl/lm_wbuild_lane.sv rtl/lm_wbuild_input.sv \
  rtl/lm_wbuild_post.sv

TESTS += wbpost_random
wbpost_random_KIND := sv
wbpost_random_TOP := tb_lm_wbuild_post
wbpost_random_FILES := $(WBPOST_RTL) dv/tb/tb_lm_wbuild_post.sv
wbpost_random_CSRC := dv/tb/tb_lm_wbuild_post_dpi.cpp dv/model/lm_model.cpp
wbpost_random_CFLAGS := -Idv/model
wbpost_random_ARGS := +seed=1 +name=wbpost_random
wbpost_random_TIMEOUT := 1200
