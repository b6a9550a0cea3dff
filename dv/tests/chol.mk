# Decomposition engine

CHOL_FILES := rtl/lm_pkg.sv rtl/lm_chol_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_skid.sv rtl/lm_fp32_fma.sv \
  rtl/lm_sfu_table.sv rtl/lm_sfu.sv rtl/lm_chol_lane.sv rtl/lm_chol_sched.sv rtl/lm_chol_pivot.sv \
  rtl/lm_chol_intake.sv rtl/lm_chol_drain.sv rtl/lm_chol.sv dv/tb/tb_lm_chol.sv

# Every K, directed cases, gaps and back-pressure, then a steady run at K = 16
TESTS += chol_random
chol_random_KIND := sv
chol_random_TOP := tb_lm_chol
chol_random_FILES := $(CHOL_FILES)
chol_random_CSRC := dv/model/lm_model.cpp
chol_random_CFLAGS := -Idv/model
chol_random_ARGS := +seed=1 +name=chol_random
chol_random_TIMEOUT := 1800

# Steady-state cycles per matrix at K = 16 against the budget of 240
TESTS += chol_throughput
chol_throughput_KIND := sv
chol_throughput_TOP := tb_lm_chol
chol_throughput_FILES := $(CHOL_FILES)
chol_throughput_CSRC := dv/model/lm_model.cpp
chol_throughput_CFLAGS := -Idv/model
chol_throughput_ARGS := +seed=2 +name=chol_throughput +check_budget
chol_throughput_TIMEOUT := 1200

# The same plan with the RAM macro models
TESTS += chol_macros
chol_macros_KIND := sv
chol_macros_TOP := tb_lm_chol
chol_macros_FILES := dv/tb/lm_macros.f $(CHOL_FILES)
chol_macros_CSRC := dv/model/lm_model.cpp
chol_macros_CFLAGS := -Idv/model
chol_macros_ARGS := +seed=3 +name=chol_macros
chol_macros_TIMEOUT := 1800
