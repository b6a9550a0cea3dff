# m014: push_last keeps its default only when no beat is pushed, and the FIFO RAM writes nothing then

# The FIFO RAM becomes flops, so each word's next value is compared with its write enable in view.
# The FIFO is 4 entries deep here instead of 128: the mutated line is in the framing logic, whose
# behaviour does not depend on the depth, and at full depth the proof took over an hour.
[gold]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_ingress -G FIFO_DEPTH=4 gold/rtl/lm_pkg.sv gold/rtl/lm_ram_1r1w.sv gold/rtl/lm_fifo.sv gold/rtl/lm_skid.sv gold/rtl/lm_ingress.sv
prep -top lm_ingress
memory_map

[gate]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_ingress -G FIFO_DEPTH=4 gate/rtl/lm_pkg.sv gate/rtl/lm_ram_1r1w.sv gate/rtl/lm_fifo.sv gate/rtl/lm_skid.sv gate/rtl/lm_ingress.sv
prep -top lm_ingress
memory_map

# The push, its kind and the FIFO entry differ or must be seen together, so they stay unmatched and
# the word partitions reach back to the framing state
[match lm_ingress]
gold-nomatch push
gold-nomatch push_kind
gold-nomatch push_last
gold-nomatch data_beat
gold-nomatch push_entry
gold-nomatch u_fifo.i_valid
gold-nomatch u_fifo.i_data
gold-nomatch u_fifo.push
gold-nomatch u_fifo.g_ram.u_ram.i_wen
gold-nomatch u_fifo.g_ram.u_ram.i_wdata

[collect *]
join *

# The read port of the mapped RAM is a 128-way word select that the bit-level SAT miter does not
# finish, so it goes to ABC, which merges the two identical copies
[strategy sat]
use sat
depth 1
noapply lm_ingress.u_fifo.g_ram.u_ram.o_rdata

[strategy pdr]
use sby
engine abc pdr
depth 1
apply lm_ingress.u_fifo.g_ram.u_ram.o_rdata
