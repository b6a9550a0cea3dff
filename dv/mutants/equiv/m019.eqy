# m019: the extra loop pass writes past the top of store_write_data, and that write is dropped

# The energy sums' small arrays become flops, because eqy cannot match them as memories. The H store
# stays a memory and is compared at its ports.
[gold]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_gram_fill gold/rtl/lm_pkg.sv gold/rtl/lm_ram_sp.sv gold/rtl/lm_gram_tree.sv gold/rtl/lm_gram_energy.sv gold/rtl/lm_gram_fill.sv
prep -top lm_gram_fill
memory_map lm_gram_fill/u_energy.*

[gate]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_gram_fill gate/rtl/lm_pkg.sv gate/rtl/lm_ram_sp.sv gate/rtl/lm_gram_tree.sv gate/rtl/lm_gram_energy.sv gate/rtl/lm_gram_fill.sv
prep -top lm_gram_fill
memory_map lm_gram_fill/u_energy.*

[strategy sat]
use sat
depth 1
