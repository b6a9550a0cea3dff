rtl/lm_pkg.sv
rtl/lm_regs_pkg.sv
rtl/lm_chol_pkg.sv
rtl/lm_wbuild_pkg.sv
rtl/lm_ram_sp.sv
rtl/lm_ram_1r1w.sv
rtl/lm_fifo.sv
rtl/lm_skid.sv
rtl/lm_pipe.sv
rtl/lm_reset_chain.sv
rtl/lm_fp32_fma.sv
rtl/lm_sfu_table.sv
rtl/lm_sfu.sv
rtl/lm_regs_jobq_decode.sv
rtl/lm_regs_jobq_counters.sv
rtl/lm_regs_jobq_irq.sv
rtl/lm_regs_jobq_apb.sv
rtl/lm_regs_jobq.sv
rtl/lm_dma_read.sv
rtl/lm_dma_write.sv
rtl/lm_dma.sv
rtl/lm_seq_fetch.sv
rtl/lm_seq_tagq.sv
rtl/lm_seq_filt.sv
rtl/lm_seq.sv
rtl/lm_gram_tree.sv
rtl/lm_gram_mac.sv
rtl/lm_gram_cvt.sv
rtl/lm_gram_energy.sv
rtl/lm_gram_fill.sv
rtl/lm_gram.sv
rtl/lm_chol_intake.sv
rtl/lm_chol_lane.sv
rtl/lm_chol_pivot.sv
rtl/lm_chol_sched.sv
rtl/lm_chol_drain.sv
rtl/lm_chol.sv
rtl/lm_wbuild_cvt.sv
rtl/lm_wbuild_lane.sv
rtl/lm_wbuild_input.sv
rtl/lm_wbuild_post.sv
rtl/lm_wbuild_factor_cvt.sv
rtl/lm_wbuild_factor.sv
rtl/lm_wbuild_energy.sv
rtl/lm_wbuild_probe_sums.sv
rtl/lm_wbuild_probe.sv
rtl/lm_wbuild_row.sv
rtl/lm_wbuild_drain.sv
rtl/lm_wbuild_build.sv
rtl/lm_wbuild_hold.sv
rtl/lm_wbuild_measure.sv
rtl/lm_wbuild_scale.sv
rtl/lm_wbuild_exit.sv
rtl/lm_wbuild.sv
rtl/lm_wstore.sv
rtl/lm_array_cell.sv
rtl/lm_array_row.sv
rtl/lm_array_group.sv
rtl/lm_array.sv
rtl/lm_ingress_fifo.sv
rtl/lm_ingress.sv
rtl/lm_egress.sv
rtl/lm_top.sv
