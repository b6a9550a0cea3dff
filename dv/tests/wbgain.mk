# Uplink gain and exponent of the weight build's store words
TESTS += wbgain_random
wbgain_random_KIND := sv
wbgain_random_TOP := tb_lm_wbuild_gain
wbgain_random_FILES := rtl/lm_pkg.sv rtl/lm_wbuild_pkg.sv dv/tb/tb_lm_wbuild_gain.sv
wbgain_random_CSRC := dv/tb/tb_lm_wbuild_gain_dpi.cpp dv/model/lm_model.cpp
wbgain_random_CFLAGS := -Idv/model
wbgain_random_ARGS := +seed=1 +name=wbgain_random
