# Gram unit

GRAM_FILES := rtl/lm_pkg.sv rtl/lm_ram_sp.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_skid.sv rtl/lm_gram_tree.sv \
  rtl/lm_gram_mac.sv rtl/lm_gram_cvt.sv rtl/lm_gram_energy.sv rtl/lm_gram_fill.sv rtl/lm_gram.sv dv/tb/tb_lm_gram.sv

TESTS += gram_random
gram_random_KIND := sv
gram_random_TOP := tb_lm_gram
gram_random_FILES := $(GRAM_FILES)
gram_random_CSRC := dv/model/lm_model.cpp
gram_random_CFLAGS := -Idv/model
gram_random_ARGS := +seed=1 +blocks=400 +name=gram_random

TESTS += gram_macros
gram_macros_KIND := sv
gram_macros_TOP := tb_lm_gram
gram_macros_FILES := dv/tb/lm_macros.f $(GRAM_FILES)
gram_macros_CSRC := dv/model/lm_model.cpp
gram_macros_CFLAGS := -Idv/model
gram_macros_ARGS := +seed=2 +blocks=100 +name=gram_macros
