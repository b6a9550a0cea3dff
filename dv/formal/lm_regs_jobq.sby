[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top lm_regs_jobq lm_pkg.sv lm_regs_pkg.sv lm_regs_jobq_decode.sv lm_regs_jobq_counters.sv lm_regs_jobq_irq.sv lm_regs_jobq_apb.sv lm_regs_jobq.sv lm_regs_jobq_shadow.sv lm_regs_jobq_props.sv
# Decode results become free inputs, constrained by the assumptions in lm_regs_jobq_props
cutpoint lm_regs_jobq/w:u_decode.o_*
# Outputs that no property reads are dropped, so the register data leave the model
delete -port lm_regs_jobq/o:*
prep -top lm_regs_jobq

[files]
rtl/lm_pkg.sv
rtl/lm_regs_pkg.sv
rtl/lm_regs_jobq_decode.sv
rtl/lm_regs_jobq_counters.sv
rtl/lm_regs_jobq_irq.sv
rtl/lm_regs_jobq_apb.sv
rtl/lm_regs_jobq.sv
dv/formal/lm_regs_jobq_shadow.sv
dv/formal/lm_regs_jobq_props.sv
