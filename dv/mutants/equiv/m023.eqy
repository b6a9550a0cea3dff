# m023: with shift_raw at 0 the product and addend bases are equal, so either branch gives the same base

[gold]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_fp32_fma gold/rtl/lm_pkg.sv gold/rtl/lm_fp32_fma.sv
prep -top lm_fp32_fma

[gate]
plugin -i slang
read_slang -D SYNTHESIS --ignore-assertions --top lm_fp32_fma gate/rtl/lm_pkg.sv gate/rtl/lm_fp32_fma.sv
prep -top lm_fp32_fma

# The shift and both bases are left unmatched, so the partition of base_s0 reaches back to the
# exponents and sees that the bases agree at a shift of 0
[match lm_fp32_fma]
gold-nomatch addend_above
gold-nomatch shift_raw
gold-nomatch base_prod
gold-nomatch base_addend
gold-nomatch base_s0

[strategy sat]
use sat
depth 1
