FP32 units
==========

``lm_fp32_fma`` and ``lm_sfu`` carry out the FP32 arithmetic and the
reciprocal and inverse square root of the numerics chapter, bit for bit.
Both take one operation per cycle and have fixed latencies from
``rtl/lm_pkg.sv``.

Fused multiply-add
------------------

``lm_fp32_fma`` computes ``fma(a, b, c)`` with one rounding, the input
flush and the result flush. It has ``FMA_LAT = 5`` register stages.

=====  ==========================================================
Stage  Work
=====  ==========================================================
1      unpack, flush, special results, exponents and addend shift,
       two 24x12 partial products
2      product sum, addend alignment with a sticky bit
3      add, or subtract both ways and keep the magnitude and sign
4      leading-zero count and normalizing shift
5      round to nearest even, overflow and underflow, pack
=====  ==========================================================

=============  =====  ======  ===========================================
Port           Dir    Width   Meaning
=============  =====  ======  ===========================================
``i_clk``      in     1       clock
``i_rst_n``    in     1       synchronous reset, active low
``i_valid``    in     1       operands are valid this cycle
``i_a``        in     32      multiplicand
``i_b``        in     32      multiplier
``i_c``        in     32      addend
``o_valid``    out    1       ``i_valid`` delayed by ``FMA_LAT``
``o_result``   out    32      ``fma(i_a, i_b, i_c)``, ``FMA_LAT`` cycles
                              after the operands
=============  =====  ======  ===========================================

Reset clears only the valid pipeline. Operations in flight when the reset
is asserted are lost, and an operation can be issued in the first cycle
after the reset ends. There are no negate inputs, because callers flip sign
bits outside.

The product is never shifted. We place the 24-bit addend significand in a
76-bit window whose bit 0 is worth ``2^(Ea + Eb - 47)``, with the 48-bit
product in bits 48 to 1, and shift the addend right by ``Ea + Eb - Ec +
27``. Bits shifted below bit 0 are ORed into it. Because that only happens
when the addend is at least 2^23 times smaller than the product, the
rounding of the sum does not change. When the addend would sit above the
window, it is pinned with its lowest bit at bit 51 and the window is
rescaled to the addend. The product then lies below half an ulp of any
result, so it only acts as a sticky bit. For example, ``fma(0x4E50A200,
0xAEA20238, 0x4A800000)`` subtracts about 0.065 from 2^22 and must give
2^22 (0x4A800000); pinning the addend only two bits above the product gave
0x4A7FFFFF, which the directed vectors now cover.

Stage 3 forms the product minus the addend and the addend minus the product
in two adders and keeps the one that is not negative, so no complement is
needed before normalizing. An exact cancellation gives +0.

The underflow rule is checked in stage 5 on the normalized exponent ``E``
before rounding. A result with ``E >= -126`` is rounded normally. With ``E
= -127`` the exact value is at least ``2^-126 - 2^-150`` exactly when the
24 kept bits are all ones, and IEEE rounding then reaches 2^-126, so the
result is ``+-2^-126`` whatever the guard and sticky bits say. Every other
result below 2^-126 is flushed to a zero of its sign. For example,
``fma(0x85324E10, 0x3AB7C66A, -0.0)`` is about ``-(2^-126 - 2^-150.5)``
and gives 0x80800000, where rounding with an unbounded exponent would give
the all-ones significand at 2^-127 and a flush to -0.

Synthesis of ``lm_fp32_fma`` alone at the slow corner (RVT cells,
2,778 ps, 30 % of the period kept outside each port) met the clock by the
layout estimate, with about 4,200 cells and 545 registers. The latest path
runs from an operand port into the partial product registers.

Reciprocal and inverse square root
----------------------------------

``lm_sfu`` takes ``SFU_LAT = 32`` cycles for both operations. Stage 1
flushes ``x``, reads the seed table and sorts out the special inputs. Six
``lm_fp32_fma`` instances follow in a chain, each taking its operands five
cycles after the one before, and stage 32 merges the special results.

=============  =====  =======  ==========================================
Port           Dir    Width    Meaning
=============  =====  =======  ==========================================
``i_clk``      in     1        clock
``i_rst_n``    in     1        synchronous reset, active low
``i_valid``    in     1        an operation is issued this cycle
``i_op``       in     1        ``SFU_RECIP`` or ``SFU_RSQRT``
``i_x``        in     32       operand
``i_tag``      in     TAG_W    caller's tag, returned with the result
``o_valid``    out    1        ``i_valid`` delayed by ``SFU_LAT``
``o_y``        out    32       ``recip(x)`` or ``rsqrt(x)``
``o_tag``      out    TAG_W    ``i_tag`` delayed by ``SFU_LAT``
=============  =====  =======  ==========================================

The chain runs the same six operations for both, and ``y0`` is the seed:

===  ==============  ============================  =========================
FMA  Stage           Reciprocal                    Inverse square root
===  ==============  ============================  =========================
1    1               ``t = fma(y0, 1.0, -0.0)``    ``t = fma(y0, y0, -0.0)``
2    6               ``e = fma(-x, t, 1.0)``       ``e = fma(-x, t, 1.0)``
3    11              ``y1 = fma(y0, e, y0)``       ``y1 = fma(y0/2, e, y0)``
4    16              ``t = fma(y1, 1.0, -0.0)``    ``t = fma(y1, y1, -0.0)``
5    21              ``e = fma(-x, t, 1.0)``       ``e = fma(-x, t, 1.0)``
6    26              ``y2 = fma(y1, e, y1)``       ``y2 = fma(y1/2, e, y1)``
===  ==============  ============================  =========================

The first operation of the reciprocal returns ``y0`` unchanged, which
matches the two-operation step of the numerics chapter. ``y/2`` is formed
by decrementing the exponent field. It would be flushed to a signed zero
for an exponent field of 1 or less, but the chain never meets such a value.
``x``, ``y0`` and ``y1`` travel in delay lines beside the chain, and the
special result travels as a two-bit kind and a sign.

The seed is ``2^(c - 1) (1 + m/128)`` times the power of two of the recipe,
where ``m`` and the carry ``c`` come from ``rtl/lm_sfu_table.sv``. That
file is written by ``rtl/gen/gen_sfu_table.py`` from the table formulas.
No entry of ``Tr`` or ``Ts`` rounds up to 1.0, so every carry is 0 today,
but the generator and the RTL handle one. The seed exponent is ``253 + c -
E`` for the reciprocal and ``126 + c - floor((E - 127)/2)`` for the inverse
square root, with ``E`` the biased exponent of ``x``.

Synthesis of ``lm_sfu`` at the slow corner met the clock with about 22,100
cells and 3,800 registers. The latest path is the add stage of one FMA.

Accuracy
--------

The ``sfu_accuracy`` test evaluates the recipe with SoftFloat on 200,000
random and 5,174 directed inputs (seed 1) and compares each result with
``1/x`` or ``1/sqrt(x)`` computed in binary64 and rounded to FP32.

=========================================  ==========  ===================
Operation and range                        Max error   Correctly rounded
=========================================  ==========  ===================
``recip``, ``2^-126 <= |x| < 2^126``       1 ulp       99.0 %
``rsqrt``, ``2^-126 <= x < 2^126``         1 ulp       87.0 %
=========================================  ==========  ===================

The test fails if either bound exceeds 1 ulp. Two input ranges fall
outside the table, and both are properties of the recipe that the
reference model shares:

* ``recip`` of ``|x|`` from 0x7E7FFC11 up to 2^126 (1,007 values of each
  sign) gives a zero. The first Newton step approaches ``1/x`` from below
  and lands under 2^-126, so it is flushed, although ``1/x`` itself is
  normal.
* ``rsqrt`` of ``x >= 2^126`` is off by a factor between about 0.55 and
  2.3. Here ``t = y * y`` falls below 2^-126 in at least one step and is
  flushed, which leaves ``e = 1`` and turns the step into ``y = 1.5 y``.

Neither range is reached in the decomposition, whose pivots and column
norms are in the normalized scale, far below 2^126.

Tests
-----

=================  ==========================================================
Test               Checks
=================  ==========================================================
``fma_vectors``    ``lm_fp32_fma`` against 100,000 random and about 8,100
                   directed SoftFloat vectors, among them 406 exact results
                   in ``[2^-126 - 2^-150, 2^-126 - 2^-151)``
``sfu_vectors``    ``lm_sfu`` against 50,000 random and 5,174 directed
                   results of the recipe computed with SoftFloat, tags
                   included
``sfu_accuracy``   the error bounds of the table above
=================  ==========================================================

``dv/scripts/gen_fp_vectors.py`` writes the vector files into the build
folder with seed 1. The directed FMA vectors cover zeros of both signs,
infinities, NaNs, subnormal inputs and results, the underflow window and
its edges, overflow, exact and massive cancellation, far-apart exponents
in both orders and powers of two. The directed SFU inputs cover zeros,
infinities, NaNs, negative and subnormal inputs, every power of two,
the largest and smallest normals, every table index at both parities and
the flushed reciprocal range. Both testbenches issue a third of the
vectors back to back and the rest with random gaps, reset the unit in
mid-traffic, issue again in the first cycle after the reset and check that
every result arrives exactly ``FMA_LAT`` or ``SFU_LAT`` cycles after its
operands.
