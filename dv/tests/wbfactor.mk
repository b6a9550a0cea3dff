# Per-layer factors of the weight build

WBFACTOR_RTL := rtl/lm_pkg.sv rtl/lm_fifo.sv rtl/lm_fp32_fma.sv rtl/lm_sfu_table.sv rtl/lm_sfu.sv \
  rtl/lm_wbuild_cvt.sv rtl/lm_wbuild_factor_cvt.sv rtl/lm_wbuild_factor.sv

TESTS += wbfactor_random
wbfactor_random_KIND := sv
wbfactor_random_TOP := tb_lm_wbuild_factor
wbfactor_random_FILES := $(WBFACTOR_RTL) dv/tb/tb_lm_wbuild_factor.sv
wbfactor_random_CSRC := dv/tb/tb_lm_wbuild_factor_dpi.cpp dv/model/lm_model.cpp
wbfactor_random_CFLAGS := -Idv/model
wbfactor_random_ARGS := +seed=1 +name=wbfactor_random
wbfactor_random_TIMEOUT := 1200
