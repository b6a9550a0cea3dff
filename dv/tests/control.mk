# Registers, job queue and DMA

TESTS += dma_basic
dma_basic_KIND := sv
dma_basic_TOP := tb_lm_dma
dma_basic_FILES := rtl/lm_pkg.sv rtl/lm_fifo.sv rtl/lm_skid.sv rtl/lm_dma_read.sv rtl/lm_dma_write.sv rtl/lm_dma.sv dv/tb/tb_lm_dma.sv
dma_basic_ARGS := +seed=1 +name=dma_basic

TESTS += regs_jobq_basic
regs_jobq_basic_KIND := sv
regs_jobq_basic_TOP := tb_lm_regs_jobq
regs_jobq_basic_FILES := rtl/lm_pkg.sv rtl/lm_regs_pkg.sv rtl/lm_regs_jobq_decode.sv rtl/lm_regs_jobq_counters.sv rtl/lm_regs_jobq_irq.sv rtl/lm_regs_jobq_apb.sv rtl/lm_regs_jobq.sv dv/tb/tb_lm_regs_jobq.sv
regs_jobq_basic_ARGS := +seed=1 +name=regs_jobq_basic
