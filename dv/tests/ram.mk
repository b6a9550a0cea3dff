# RAM wrappers, behavioural and on macro models

TESTS += ram_basic
ram_basic_KIND := sv
ram_basic_TOP := tb_lm_ram
ram_basic_FILES := rtl/lm_ram_sp.sv rtl/lm_ram_1r1w.sv dv/tb/tb_lm_ram.sv
ram_basic_ARGS := +seed=1 +name=ram_basic

TESTS += ram_macros
ram_macros_KIND := sv
ram_macros_TOP := tb_lm_ram
ram_macros_FILES := dv/tb/lm_macros.f rtl/lm_ram_sp.sv rtl/lm_ram_1r1w.sv dv/tb/tb_lm_ram.sv
ram_macros_ARGS := +seed=1 +name=ram_macros
