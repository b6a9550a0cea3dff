[tasks]
prove
cover

[options]
prove: mode prove
# The window is longer than one load stream (about 36 cycles). A load may wait for its swap without
# limit, so helper properties make the proof inductive over that wait.
prove: depth 40
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top lm_wstore lm_pkg.sv lm_ram_sp.sv lm_wstore.sv lm_wstore_props.sv
# Bank RAM read data becomes a free input and the arrays leave the model
cutpoint lm_wstore/w:*.u_ram.o_rdata
# Outputs that no property reads are dropped, so the load data path leaves the model too
delete -port lm_wstore/o:*
prep -top lm_wstore

[files]
rtl/lm_pkg.sv
rtl/lm_ram_sp.sv
rtl/lm_wstore.sv
dv/formal/lm_wstore_props.sv
