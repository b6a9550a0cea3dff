# m014: push_last keeps its default only when no beat is pushed, and the FIFO RAMs write nothing then

# Both FIFO RAMs become flops, so each word's next value is compared with its write enable in view.
# The FIFO is 4 entries deep here instead of 128: the mutated line is in the framing logic, whose
# behaviour does not depend on the depth, and at full depth the proof of the earlier FIFO took
# over an hour.
[gold]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_ingress -G FIFO_DEPTH=4 gold/rtl/lm_pkg.sv gold/rtl/lm_ram_1r1w.sv gold/rtl/lm_skid.sv gold/rtl/lm_ingress_fifo.sv gold/rtl/lm_ingress.sv
prep -top lm_ingress
memory_map

[gate]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_ingress -G FIFO_DEPTH=4 gate/rtl/lm_pkg.sv gate/rtl/lm_ram_1r1w.sv gate/rtl/lm_skid.sv gate/rtl/lm_ingress_fifo.sv gate/rtl/lm_ingress.sv
prep -top lm_ingress
memory_map

# The push, its kind and the pushed tag differ or must be seen together, so they stay unmatched and
# the word partitions reach back to the framing state
[match lm_ingress]
gold-nomatch push
gold-nomatch push_kind
gold-nomatch push_last
gold-nomatch data_beat
gold-nomatch push_tag
gold-nomatch u_fifo.i_push
gold-nomatch u_fifo.i_push_tag
gold-nomatch u_fifo.push
gold-nomatch u_fifo.push_entry
gold-nomatch u_fifo.u_data_ram.i_wen
gold-nomatch u_fifo.u_data_ram.i_wdata
gold-nomatch u_fifo.u_tag_ram.i_wen
gold-nomatch u_fifo.u_tag_ram.i_wdata

[collect *]
join *

# The read ports of the mapped RAMs are word selects that the bit-level SAT miter does not finish,
# so they go to ABC, which merges the two identical copies
[strategy sat]
use sat
depth 1
noapply lm_ingress.u_fifo.u_data_ram.o_rdata
noapply lm_ingress.u_fifo.u_tag_ram.o_rdata

[strategy pdr]
use sby
engine abc pdr
depth 1
apply lm_ingress.u_fifo.u_data_ram.o_rdata
apply lm_ingress.u_fifo.u_tag_ram.o_rdata
