# m053: counting record beats down instead of up still raises WLAST on the fourth beat

# A record starts at beat 0 with the last beat at 3, and the third W handshake sets WLAST when the
# count plus one is 3. Counting up that count is 2, counting down it is -2, which is the same value
# in the 2-bit counter. A completion is a single beat that starts with WLAST set.
[gold]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_dma_write gold/rtl/lm_pkg.sv gold/rtl/lm_ram_1r1w.sv gold/rtl/lm_fifo.sv gold/rtl/lm_dma_write.sv
prep -top lm_dma_write
memory_map

[gate]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_dma_write gate/rtl/lm_pkg.sv gate/rtl/lm_ram_1r1w.sv gate/rtl/lm_fifo.sv gate/rtl/lm_dma_write.sv
prep -top lm_dma_write
memory_map

# The counts differ between the copies, so the W state stays unmatched and every partition that
# reads it holds the whole counter. The takes stay unmatched too, because as separate cut points a
# record and a completion could be taken at once with no take at all.
[match lm_dma_write]
gold-nomatch take
gold-nomatch take_cwr
gold-nomatch take_rwr
gold-nomatch route_in
gold-nomatch u_routes.i_valid
gold-nomatch u_routes.i_data
gold-nomatch beat_r
gold-nomatch last_beat_r
gold-nomatch wlast_r
gold-nomatch w_busy_r
gold-nomatch w_busy_nxt
gold-nomatch w_fire
gold-nomatch idle_nxt

[collect *]
join *

# The busy flop is also the WVALID port, which would otherwise cut the counter off from it
[partition *]
amend o_axi_wvalid

# Those partitions are sequential, so a SAT check of one cycle cannot show them and ABC's PDR
# proves them over every reachable state instead
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
depth 1
