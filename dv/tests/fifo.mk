# FIFO and register slice

TESTS += fifo_basic
fifo_basic_KIND := sv
fifo_basic_TOP := tb_lm_fifo
fifo_basic_FILES := rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_skid.sv dv/tb/tb_lm_fifo.sv
fifo_basic_ARGS := +seed=1 +name=fifo_basic

TESTS += fifo_macros
fifo_macros_KIND := sv
fifo_macros_TOP := tb_lm_fifo
fifo_macros_FILES := dv/tb/lm_macros.f rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_skid.sv dv/tb/tb_lm_fifo.sv
fifo_macros_ARGS := +seed=2 +name=fifo_macros
