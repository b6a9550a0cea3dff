Numerics
========

Every result of Lalitpur-MIMO is defined to the bit by the recipe in this
chapter. The reference model follows it with exact integers and with
``fmaf`` under the flush rules below, so its outputs, records and statuses
must equal the RTL's. Where the recipe names an order of operations, that
order is binding. The schedule that the hardware uses is free as long as
every position sees its operations in this order.

The thresholds and constants live in ``rtl/lm_pkg.sv``, those of the
weight build in ``rtl/lm_wbuild_pkg.sv``, and are repeated here.

Formats
-------

=============================  ==============================================
Quantity                       Format
=============================  ==============================================
Antenna sample, symbol, H      int16 I and Q (I in the low half of a lane)
Gram after loading             exact signed integer, 40 bits
Decomposition, factors, SINR   FP32, round to nearest even, flush to zero
G^-1 into the array            high and low int16 word per component
Weights in the store           int16 I and Q, exponent per word or antenna,
                               16-bit gain per uplink layer
Array accumulators             40-bit signed per component
Filter rows t                  int16 I and Q, shift per layer
Measurement sums               exact integers, at most 81 bits
=============================  ==============================================

Helpers used below:

* ``RHU(x, d)`` is ``(x + 2^(d-1)) >> d`` with an arithmetic shift for
  ``d >= 1`` and ``x`` for ``d = 0``. It rounds half up. ``d`` is clamped
  to 63, which gives 0 or -1 for every value in range.
* ``sat16(x)`` clamps to [-32768, 32767].
* ``bitlen(x)`` of a non-negative integer is the number of bits up to its
  leading one, so ``bitlen(0) = 0``.
* ``fit(S)`` of a set of signed integers is ``max(0, bitlen(m) - 15)``
  where ``m`` is the largest of ``v`` for ``v >= 0`` and ``-v - 1`` for
  ``v < 0``. It is the smallest right shift after which every member fits
  in int16 before rounding.

FP32 arithmetic
---------------

All floating-point work is done by one operation, the fused multiply-add
``fma(a, b, c) = a*b + c`` with a single rounding to nearest even. Inputs
that are subnormal are replaced by a zero of the same sign first. If the
IEEE 754 result is subnormal it is replaced by a zero of the same sign.
Note that the test is on the IEEE result with gradual underflow, so a value
just below 2^-126 that IEEE rounds up to 2^-126 is kept. Every NaN result
is 0x7FC00000. Zero signs and infinities follow IEEE 754.

A multiply ``mul(a, b)`` is ``fma(a, b, -0.0)`` and an add ``add(a, b)`` is
``fma(a, 1.0, b)``. Negating an operand is exact and free.

Complex operations are two chained FMAs per component, in the order
written. For the update ``c - p conj(q)``::

    t  = fma(-p.re, q.re, c.re);   c.re' = fma(-p.im, q.im, t)
    t  = fma(-p.im, q.re, c.im);   c.im' = fma( p.re, q.im, t)

For the accumulation ``s + conj(p) q``::

    t  = fma(p.re, q.re, s.re);    s.re' = fma(p.im, q.im, t)
    t  = fma(p.re, q.im, s.im);    s.im' = fma(-p.im, q.re, t)

On a diagonal position only the real part is computed and the imaginary
part stays +0.

Reciprocal and inverse square root
----------------------------------

``lm_sfu`` computes both from a seed table and two Newton steps made of
the FMA above. The input is flushed first.

``recip(x)``: NaN gives 0x7FC00000, a zero gives an infinity of its sign,
an infinity gives a zero of its sign, and ``|x| >= 2^126`` gives a zero of
its sign. Otherwise ``x = (-1)^s 2^e (1 + f 2^-23)`` and ``i = f >> 17``.
The seed is ``y = (-1)^s Tr[i] 2^-e`` and each of the two steps is::

    e = fma(-x, y, 1.0);   y = fma(y, e, y)

``rsqrt(x)``: NaN and every negative non-zero input give 0x7FC00000, a zero
of either sign gives +inf and +inf gives +0. Otherwise ``x = 2^e (1 + f
2^-23)``, ``p = e mod 2`` (0 or 1), ``q = (e - p)/2`` and ``i = f >> 17``.
The seed is ``y = Ts[p][i] 2^-q`` and each of the two steps is::

    t = mul(y, y);   e = fma(-x, t, 1.0);   y = fma(y/2, e, y)

where ``y/2`` is exact. The tables hold values rounded to 8 significant
bits, nearest even, from binary64 evaluations::

    Tr[i]    = RN8(1 / (1 + (2i+1)/128))                 i = 0..63
    Ts[p][i] = RN8(1 / sqrt(2^p (1 + (2i+1)/128)))       p = 0, 1

The table in the RTL is generated from these formulas and committed with
its generator.

The recipe is within 1 ulp of the exact result for ``2^-126 <= |x| <
2^126``, with two exceptions that the block never meets, because its
pivots, powers and gains stay far inside that range. For ``|x|`` just
below 2^126 a Newton step of ``recip`` falls under 2^-126 and is flushed,
so the result is 0, and for ``x >= 2^126`` the square of the seed in
``rsqrt`` is flushed, so the result is off by up to a factor of about 2.
Both are part of the definition and the model repeats them.

Gram, loading and normalization
-------------------------------

H for a block is ``H[m][j]`` for antenna ``m < M`` and layer ``j < K``.
Antennas at or beyond M and layers at or beyond K are treated as zero
whatever memory holds. ``lm_gram`` forms the upper triangle exactly::

    G[a][b].re = sum_m ( H[m][a].re H[m][b].re + H[m][a].im H[m][b].im )
    G[a][b].im = sum_m ( H[m][a].re H[m][b].im - H[m][a].im H[m][b].re )

for ``a <= b < K``. The order of summation is free because the arithmetic
is exact.

Layer ``k`` is dead when ``G[k][k] = 0``. The loading ``L0`` is the
descriptor's noise variance for MMSE, its regularization term for RZF and
0 for ZF, an unsigned integer in the units of G. The loaded Gram adds
``L0`` to every live diagonal entry.

The normalization exponent is ``s = bitlen(D) - 1`` where ``D`` is the
largest loaded live diagonal entry, so ``D 2^-s`` lies in [1, 2). With no
live layer ``s = 0``. Each entry is converted to FP32 by rounding the
integer to nearest even and scaling by ``2^-s``, which is exact. A dead
layer's row and column are replaced by the identity (1.0 on the diagonal,
0 elsewhere). Positions at or beyond K are 0. The result is the matrix
``A`` that ``lm_gram`` sends on, with ``s`` and the dead mask.

A block with an error response on any of its H beats is poisoned. Its
matrix is undefined, no dead layer is detected, and the decomposition runs
once without pivot checks. Nothing downstream depends on its values.

Decomposition
-------------

``lm_chol`` makes up to three attempts ``r = 0, 1, 2`` on the kept input
``A``. Attempt ``r`` uses ``A_r``, which is ``A`` with
``add(A[k][k], delta_r)`` on every live diagonal entry, where ``delta_0 =
0`` (no add), ``delta_1 = 2^-15`` and ``delta_2 = 2^-12``. Dead layers are
not loaded. The loadings do not accumulate. The pivot threshold of column
``j`` is ``T_0 = 2^-20`` on the first attempt and ``T_r = A_r[j][j].re *
2^-9`` on attempts 1 and 2, which is an exact scaling.

Cholesky, right-looking in column order, for ``j = 0 .. K-1``::

    d    = A[j][j].re                     (current value)
    fail if not (d >= T_r) or d is not finite
    r_j  = rsqrt(d)
    U[j][i] = mul(A[j][i], r_j)           each component, i = j+1 .. K-1
    A[a][b] = A[a][b] - U[j][b] conj(U[j][a])
                                          j < a <= b < K

A failed pivot ends the attempt. If attempt 2 fails too, the block has
failed: its G^-1 is all zero, ``retries = 2`` and the failure flag is set.
Otherwise ``retries`` is the number of the attempt that succeeded.

The largest live diagonal of ``A`` lies between 1 and 2, so the fixed
threshold of the first attempt is 2^-20 to 2^-21 of it. In exact
arithmetic no Cholesky pivot is below the smallest eigenvalue, and the
largest eigenvalue is at least the largest diagonal. A matrix with a
loaded condition number up to 10^5 (about 2^16.6) therefore has no pivot
below 2^-16.6, which leaves a factor of about 10 for rounding, and every
block of the accuracy targets succeeds at once. A threshold relative to
the pivot's own diagonal would not catch a faint copy. With layer ``b`` of
H equal to layer ``a`` over 64 to 1024, the diagonal of ``b`` is 2^-12 to
2^-20 of the normalized diagonal ``D`` of ``a``, and its pivot is rounding
noise plus any RZF term, near 2^-32 of ``D`` for a regularization of
2^-32 of the largest diagonal. That pivot can pass 2^-20 of its own
diagonal and leave a loaded condition number near 2^32, past the 24-bit
mantissa, while against 2^-20 it fails and the block succeeds after one
retry. An MMSE or RZF loading of 2^-20 or more of the largest diagonal
holds the pivot of such a copy above the threshold, so that block is
decomposed at once with its own loading. Whether the copy's downlink
column can then be sent is decided by section Downlink column tests. Note
that a layer more than about 60 dB below the strongest (own diagonal under
2^-20) always retries, even when it is independent of the others, and the
loading then outweighs its own diagonal.

A retried matrix has a loading between half and all of ``delta_r``
relative to its largest live diagonal. It therefore has a loaded
condition number of about 2^15 or 2^12 in the pair that failed, and the
FP32 Cholesky, the inverse and the rows ``t`` keep the direction of the
rescued columns (section Filter rows). The loading is added to every live
layer, so a retried block is solved for ``G + lam I`` with ``lam = L0 +
delta_r 2^s``.

On a retry the threshold follows the loaded diagonal of the pivot, so
that a layer that is too close to the others still fails. With layer
``b`` of H equal to layer ``a`` times ``c``, the pivot of ``b`` is about
``delta_r (1 + c^2)`` against a loaded diagonal of about ``c^2 D +
delta_r``, where ``D`` is the normalized diagonal of ``a``. For ``D``
between 1/2 and 2 and the other layers at a comparable power this gives:

=======================  ==============================
Layer b of H             Outcome
=======================  ==============================
independent of layer a   success at once
layer a over 16          success after one retry
layer a over 4           success after two retries
equal to layer a         failure
=======================  ==============================

Forward substitution for ``X = L^-1``, where ``L[i][k] = conj(U[k][i])``,
per column ``j`` and row ``i > j``::

    X[j][j] = r_j
    S = +0
    for k = j .. i-1:  S = S + conj(U[k][i]) X[k][j]
    X[i][j] = mul(-r_i, S)                 each component

The accumulation ``S + conj(u) x`` uses the ``s + conj(p) q`` form with
``p = u``, ``q = x``.

Inverse, ``G^-1 = X^H X``, upper triangle, per position ``a <= b < K``::

    S = +0
    for k = b .. K-1:  S = S + conj(X[k][a]) X[k][b]
    Ginv[a][b] = S

Positions at or beyond K are 0. A dead layer comes out with 1.0 on its
diagonal and zeros elsewhere because its row was the identity.

Post-processing
---------------

``lm_wbuild`` turns G^-1 into the array operands in the normalized scale
and keeps ``s`` for the exponents. It computes no gains or record values
from G^-1. Terms such as ``1 - lam g``, with ``lam`` the total loading,
are small differences of large FP32 numbers for nearly dependent layers,
so nothing computed from G^-1 in FP32 predicts ``W H`` there. We measure the
gains, the SINR and the column powers instead, with exact integers, on the
rounded rows that are actually stored (see Measurement and factors).

A layer ``k`` is live when ``k < K``, it is not dead and the block has
neither failed nor been poisoned. For each live layer, with ``g =
Ginv[k][k].re``, which is positive after every successful decomposition:

Uplink. ``R[k][j] = Ginv[k][j]`` (or its conjugate from the upper
triangle), each component, ``j < K``. No gain is applied.

Downlink::

    gg   = mul(g, 2.0) if s is odd, else g
    dsc  = rsqrt(gg)
    C[j][k] = mul(dsc, Ginv[j][k])        each component, j < K

Column ``k`` of ``P0 = H C 2^-floor(s/2)`` then has a power of at most 1,
and exactly 1 when the Gram carries no loading.

The row of R or column of C of a layer that is not live is zero, and so is
all of R or C of a failed or poisoned block.

Block floating point
--------------------

For every output layer ``k`` (row k of R, or column k of C), ``E_k`` is
the largest unbiased exponent of the non-zero components in it, and 0 when
all are zero. Each component ``v`` becomes::

    V  = round_half_even(v * 2^(29 - E_k))     |V| < 2^30
    hi = V >> 15                               arithmetic
    lo = V - hi * 2^15                         0 .. 32767

Weight build
------------

The array forms, per antenna half ``h`` and cell ``(k, m')`` with antenna
``a = 32h + m'``, two passes over ``j = 0 .. K-1``::

    acc = sum_j x_lo(k, j) y(a, j)        low pass, from 0
    acc = RHU(acc, 15)                    each component
    acc = acc + sum_j x_hi(k, j) y(a, j)  high pass

For W, ``x(k, j)`` is R[k][j] and the product is ``x conj(H[a][j])``. For
P, ``x(k, j)`` is C[j][k] and the product is ``x H[a][j]``. ``H[a][j]`` is
0 for ``a >= M``. The accumulation is exact in 40 bits. After the high
pass the accumulator holds, to within the rounding::

    acc(k, a) = 2^(14 - E_k + s) W0[k][a]           uplink
    acc(k, a) = 2^(14 - E_k + floor(s/2)) P0[a][k]  downlink

where ``W0 = 2^-s R H^H`` is ``G^-1 H^H`` with G^-1 in the units of the
integer Gram, and ``P0 = H C 2^-floor(s/2)`` is the precoder before its
column factors. We write ``u_k`` for the exponent of layer ``k``, ``14 -
E_k + s`` on the uplink and ``14 - E_k + floor(s/2)`` on the downlink.

Filter rows
-----------

The drain keeps the raw accumulators of both antenna halves until the
whole block has been drained, because one shift covers a layer across
both halves. Accumulators of antennas at or beyond M, of layers at or
beyond K and of layers that are not live count as zero.

For layer ``k`` (row ``k`` of the array in both halves, for W and for P),
``Z_k = fit(S)`` over every component of the layer at the antennas ``a <
M``, and::

    t(k, a) = sat16(RHU(acc(k, a), Z_k))  each component

The ``sat16`` only acts when RHU rounds 32767.5 up. ``t(k, a)`` is the
filter row (uplink) or precoder column (downlink) of layer ``k`` at full
int16 precision, equal to ``2^(u_k - Z_k) W0[k][a]`` or ``2^(u_k - Z_k)
P0[a][k]`` to within the rounding. On the downlink we keep the layer first
in ``t(k, a)`` as well, although the layer is the column of P.

The precision of a downlink column is set by ``t``. When the largest
component of ``t(k, .)`` is at least ``2^(b-1)``, and every component is off
by at most 1/2, the rounding turns the column by an angle ``theta`` with
``1 - |cos theta| <= sin^2 theta <= M 2^(1-2b)``. After a retry on
dependent columns ``E_k`` is set by the large entries of C along the
dependent direction, which cancel in ``H C``, so the accumulators of such
a column are smaller than 2^29 by roughly the loaded condition number.
With the loadings above, ``t`` kept at least 10 bits in the direction
tests on a layer equal to another over 4 or 16, and we take ``b = 7``.
Every live column should therefore keep ``1 - |cos theta| <= M 2^-13``
(-21 dB at M = 64, -30 dB at M = 8) against the float64 precoder ``H (G +
lam I)^-1`` of the integer Gram, where ``lam`` is ``L0`` plus the retry
loading ``delta_r 2^s``. This is a property of the recipe, not a
requirement. A faint exact copy of another layer that passes the first
attempt keeps fewer bits, and section Downlink column tests excludes such a
column when it has too few.

Measurement and factors
-----------------------

Uplink, for a live layer ``k``, with ``H[a][j]`` the block's H from the H
store (0 for ``a >= M``)::

    T[k][j] = sum_{a<M} t(k, a) H[a][j]              j < K, no conjugate
    A_k     = T[k][k].re
    S_k     = T[k][k].re^2 + T[k][k].im^2
    I_k     = sum_{j<K, j!=k} ( T[k][j].re^2 + T[k][j].im^2 )
    N_k     = sum_{a<M} ( t(k, a).re^2 + t(k, a).im^2 )

Downlink, for a live layer ``k``::

    Pw_k    = sum_{a<M} ( t(k, a).re^2 + t(k, a).im^2 )

The sums are exact and their order is free. Each component of ``T`` fits
in 40 bits signed (``|T| < 2^38``), and the unsigned sums stay within
``S_k < 2^77``, ``I_k < 2^81`` and ``N_k, Pw_k <= 2^37`` (equal only when
every component is -32768).

``cvt(x)`` rounds an integer of any width to FP32, nearest even, which is
exact for ``|x| < 2^24``. With ``nv = cvt(noise_var)`` (the descriptor's
noise variance, for every algorithm) and ``B_k = T[k][k].im``, a live
uplink layer is weak when ``not (A_k > 4 |B_k|)``, and otherwise::

    f_k  = recip(cvt(A_k))
    den  = fma(nv, cvt(N_k), cvt(I_k))
    sinr = mul(cvt(S_k), recip(den))      if den > 0, else +inf

Its record value is ``sinr``. ``f_k`` is the unbiasing gain, so that
``Re (W H)[k][k] = 1`` for the row ``f_k t(k, .)``. ``T``, ``t`` and their
squares carry the same power of two, which cancels, and ``noise_var`` is
in the units of G (integer H squared). ``sinr`` is therefore the SINR
``|(W H)kk|^2 / (sum_{j!=k} |(W H)kj|^2 + noise_var ||w_k||^2)`` of the
rounded row, evaluated once in FP32 from exact sums. The factor is real,
so it leaves ``(W H)[k][k] = 1 + j B_k / A_k``. A layer whose effective
gain is turned by more than about 14 degrees is excluded rather than sent
on with a gain error above 0.25.

A live downlink layer is dead when ``Pw_k = 0``, because nothing of it
can be transmitted. The column of P0 of a live layer is never zero in
exact arithmetic, so this is a loss of precision in ``t``, which the
retry loadings keep away from the rescued columns. Otherwise::

    f_k   = rsqrt(cvt(Pw_k))
    value = cvt(Pw_k) 2^(2 (Z_k - u_k))

``f_k`` makes the column unit power. The record value is the measured
power of column ``k`` of P0, at most 1 up to rounding. The scaling by a
power of two is exact, and a result below 2^-126 would be flushed to +0.
A live downlink layer that is not dead can still be weak by the two tests
of section Downlink column tests, which use ``value``.

A weak or dead layer is excluded. Its weights are zero and its record
value is 0. A weak layer sets its bit in the weak mask, in both
directions, and the job gets the weak-layer flag. A dead layer sets only
its dead bit, whether its H column is all zero or its downlink column
power is zero, and the job gets the dead-layer flag in both cases. A
failed or poisoned block has every weight and record value 0.

Downlink column tests
---------------------

A downlink column must never leave the block in a direction that the
arithmetic could not hold, because ``f_k`` would then send it at full
power. Column ``k`` of P0 is a sum over ``j`` of column ``j`` of H times
``C[j][k]``, and when a layer is a faint copy of another under light
loading these terms are far larger than their sum and cancel. Two
precisions then limit the column: the 30-bit operands with the rounding in
the array, and the FP32 inverse. We judge each where it acts. A live
downlink layer with ``Pw_k > 0`` is weak when it fails either test
below. Both lead to the same outcome, so their order does not matter. The
uplink needs neither, because its SINR is measured on the
stored rows and shows a cancelled row as the poor row that it is.

Built column
~~~~~~~~~~~~

``b_k = bitlen(m_k)``, where ``m_k`` is the largest of ``v`` for ``v >=
0`` and ``-v - 1`` for ``v < 0`` over both components of ``acc(k, a)`` for
every antenna ``a < M``, after the high pass and before the shift ``Z_k``
(section Filter rows). It is the number that gives ``Z_k = max(0, b_k -
15)``. The layer is weak when::

    b_k < DL_COL_BITS                     DL_COL_BITS = 7

Because ``Z_k = 0`` whenever ``b_k <= 15``, such a column has ``t(k, a) =
acc(k, a)``, so the test gives the same result on the components of ``t``.

The threshold is the ``b = 7`` of section Filter rows. A column whose
largest component is at least ``2^(b-1)`` and whose components are each
off by at most 1/2 is turned by ``sin^2 theta <= M 2^(1-2b)``, which is
the direction bound ``M 2^-13`` for ``b = 7``. A column of 15 bits or
fewer is not rounded again in ``t``, so its error against ``H C``, formed
exactly from the FP32 columns of C, is the rounding of the low pass (at
most 1/2) plus the rounding of the operands to 30 bits (at most ``2^-16
(|H.re| + |H.im|)`` per term, independent between terms). Over the faint
and retried copies of the direction tests we measured that error at 0.30
LSB rms per component at K = 2 and 0.41 at K = 16, the largest 2.4 LSB.
Summed over the column that is about ``2 M 0.41^2 = 0.34 M`` against the
``M/2`` that the bound allows for 7 bits. A column with fewer bits has no
such margin. Without this test, every copy column of those tests that
missed the bound kept 4 bits or fewer, and a column of 4 bits at M = 8 can
be turned by -12 dB.

FP32 inverse
~~~~~~~~~~~~

The error of the FP32 inverse grows with the cancellation in ``H
G^-1``, which we measure from positive terms only. ``N_j`` is the unloaded
diagonal ``G[j][j]`` of a live layer, rounded to FP32 nearest even and
scaled by ``2^-s`` exactly, the conversion that ``lm_gram`` applies to the
loaded diagonal. It lies in ``[2^-s, 2)``, so it is normal. With ``g_k =
Ginv[k][k].re`` and ``value_k`` the value of section Measurement and
factors, as it is before an exclusion clears it::

    w_j  = mul(N_j, rsqrt(N_j))                   live j < K
    S_k  = +0
    for j = 0 .. K-1, live j only:
        S_k = fma(w_j, |Ginv[j][k].re|, S_k)
        S_k = fma(w_j, |Ginv[j][k].im|, S_k)
    lhs  = mul(S_k, S_k)
    rhs  = mul(mul(g_k, value_k), DL_SPREAD_MAX)  DL_SPREAD_MAX = 2^36

and the layer is weak when ``lhs > rhs``. ``|x|`` clears the sign bit.
``Ginv[j][k]`` for ``j > k`` is read from ``Ginv[k][j]``, whose components
have the same magnitudes, and on the diagonal the imaginary part is +0.
``DL_SPREAD_MAX`` is 0x51800000, so the last multiply is exact. Every
operand is finite and non-negative, so no NaN arises and the comparison is
of two real numbers. A ``value_k`` that was flushed to +0 therefore
excludes the layer.

``w_j`` is ``|H_j| 2^(-s/2)`` up to rounding, where ``H_j`` is column
``j`` of H, and ``g_k value_k`` is the power of column ``k`` of ``H
G^-1`` in the same scale. So ``lhs / rhs`` is ``2^-36`` times the squared
ratio of ``sum_j |H_j| |G^-1[j][k]|`` to ``|H G^-1[., k]|``, with ``|re| +
|im|`` in place of the modulus, which needs no square root and overstates
the ratio by a factor of 2 at most.

For layer ``b`` equal to layer ``a`` over ``c``, with a total loading
``lam`` relative to the normalized diagonal of ``a``, column ``b`` of ``H
(G + lam I)^-1`` is ``h_a lam / (c det)`` and its two terms have sizes
``1 / (c det)`` and ``(1 + lam) / (c det)``. The squared ratio is
therefore about ``4 / lam^2``, whatever ``c`` is. A copy rescued by the
first retry has ``lam >= 2^-16``, so its squared ratio is at most about
2^34, or 2^35 with ``|re| + |im|``. We measured the FP32 inverse on exact
copies over 1, 2, 4, 64, 256 and 1024 that passed the first attempt under
RZF regularizations of 2^-20 to 2^-15 of the largest diagonal, at 64x16,
32x8, 16x4 and 8x2 (``make test-model_dl_faint_rzf_direction`` and
``test-model_dl_copy_rzf_direction``, layers 0 and 1 of 288 blocks). The
direction error of ``H G^-1`` itself first passed the bound at a squared
ratio of 2^40.1, and every column at 2^36 or less stayed at least 11 dB
below the bound. The ordinary blocks are those of ``make
test-model_dl_ordinary_columns``. ``DL_SPREAD_MAX`` therefore lies a
factor of 2 above any rescued copy and a factor of 16 below the first
miss, and it excludes an exact copy under a loading below about 2^-17.

=========================================  ================  ===================
Columns                                    Squared ratio     FP32 ``H G^-1``
=========================================  ================  ===================
576 ordinary blocks, loaded condition      2^18.3 at most    within the bound
numbers 10^3 to 10^5
copies rescued by one retry                2^33.8 at most    within the bound
copies at their first attempt, 399         2^36 at most      11.2 dB below the
columns                                                      bound at worst
copies at their first attempt, 107         2^36 to 2^40      within the bound
columns
copies at their first attempt, 69          above 2^40        16 above the bound
columns
=========================================  ================  ===================

Excluded columns
~~~~~~~~~~~~~~~~

An excluded column is a weak layer of section Measurement and factors: its
factor is 0 (``m_k = 0``, ``x_k = 0``, so it takes no part in ``Xmax``),
its store words are zero, its record value is 0, its bit is set in the
weak mask and the job gets the weak-layer flag. The other layers keep
their rows, powers and factors, so every remaining live column leaves with
unit power. These tests never set a dead bit.

A dead layer is not tested and takes no part in any ``S_k``. A retried
block is tested with the G^-1, ``g_k`` and ``value_k`` of the attempt that
succeeded, and ``N_j`` does not depend on the attempt. A failed or
poisoned block has no live layer, so nothing is tested and its record has
no weak bit. At K = 1 neither test can exclude the layer. Its single
operand is real with ``V`` in ``[2^29, 2^30)``, so ``b_0 >= 14``, and
``S_0^2 / (g_0 value_0)`` is ``N_0 g_0 / value_0``, which is 1 up to
rounding, because both ``N_0 g_0`` and ``value_0`` are ``G[0][0] / (G[0][0]
+ lam)``.

Store words
-----------

Each factor is split as ``f_k = m_k 2^(x_k - 23)``, with the significand
``2^23 <= m_k < 2^24`` and ``x_k`` the unbiased exponent. For a layer that
is excluded, not live or at or beyond K, ``m_k = 0`` and ``x_k = 0``.

Uplink. The store keeps the measured rows ``t`` themselves, and the factor
is applied to each layer's sum in the egress, so the weights that filter
the samples are exactly the rows that were measured. The factor becomes a
16-bit gain::

    g_k  = RHU(m_k, 8)                    2^15 <= g_k <= 2^16
    g_k  = 2^15, x'_k = x_k + 1           when g_k = 2^16
    x'_k = x_k                            otherwise

and ``g_k = 0``, ``x'_k = 0`` for a layer with ``m_k = 0``. In natural
units the filter is ``W[k][a] = t(k, a) g_k 2^(x'_k - 15)``, which differs
from ``f_k t(k, a)`` by a relative ``2^-16`` at most, in the same
direction for the whole row. The gain is a scale of the row and leaves
its SINR unchanged, so the record value is the SINR of the stored weights.
Its unbiasing gain ``Re (W H)[k][k]`` is ``1`` to within ``2^-16``, up to
the turn ``B_k / A_k`` of the measured row.

A W word is row-half ``(k, h)``, word index ``2k + h``, lane ``m'`` holds
antenna ``32h + m'``::

    word(2k + h)[m'] = t(k, 32h + m')     when g_k != 0, else 0

The sideband holds ``shift[2k + h] = 0``, ``base_exp[k] = 15 - x'_k`` (15
for a layer with ``g_k = 0``) and ``gain[k] = g_k`` for all 16 layers, so
the word's exponent is ``F = base_exp[k] - shift[2k + h] = 15 - x'_k`` and
a stored value ``w`` stands for ``w g_k 2^-F``. Unused words (``k >= K`` or
``32h >= M``) are written as zero. Because the exponents of both halves of
a row are equal, the filter adds the two half sums without rounding.

Downlink. The scaled columns are exact::

    v(k, a) = t(k, a) m_k                 each component, |v| < 2^39

and ``P[a][k] = v(k, a) 2^(x_k - 23)`` has unit column power. The ``2^(u_k
- Z_k)`` of ``t`` needs no bookkeeping, because ``f_k`` was measured on the
same ``t``.

A P word ``w`` holds antennas ``2w`` (lanes 0 to 15, layer ``k`` in lane
``k``) and ``2w + 1`` (lanes 16 to 31). Before rounding, the 16 layers of
an antenna are brought to the largest factor exponent, ``Xmax = max x_k``
over layers with ``m_k != 0`` (0 when there is none)::

    v'(k) = RHU(v(k, a), Xmax - x_k)

Then ``sh = fit(S)`` over the 32 components of that antenna and each is
stored as ``sat16(RHU(v', sh))``. The sideband holds ``base_exp[0] = 23 -
Xmax`` (other entries 0), ``shift[a] = sh`` per antenna and every
``gain[k] = 0``, and the antenna's exponent is ``F = base_exp[0] -
shift[a]``.

The reachable ranges are ``-38 <= x_k <= 0`` on the uplink (``A_k <
2^38``), where ``x'_k <= 0`` as well because ``f_k <= 1``, and ``-19 <=
x_k <= 0`` on the downlink (``Pw_k <= 2^37``). So ``base_exp`` lies in 15
to 53 on the uplink and 23 to 42 on the downlink, ``sh`` is at most 24 and
``F`` lies in -1 to 53. The 8-bit signed ``base_exp`` and 5-bit ``shift``
of the sideband hold them.

The sideband word also carries the dead and weak masks, ``retries``, the
failure and poison flags and ``s``. The record values go to the block
record only. Its layout is ``sideband_t`` in the package.

Filtering
---------

Uplink, per RE and layer row ``k``, with ``x`` the antenna samples of half
``h`` and ``w`` the stored word ``2k + h``::

    sum_h = sum_m' w[m'] x[m']            exact, w x without conjugate
    F_r   = F_0                           when M <= 32
    F_r   = min(F_0, F_1)
    y     = RHU(sum_0, F_0 - F_r) + RHU(sum_1, F_1 - F_r)     when M > 32

With the words above ``F_0 = F_1``, so ``y = sum_0 + sum_1`` exactly and
``|y| <= 2^37`` (equal only when every weight and sample is -32768 in both
components). The result of row ``k`` goes on with the gain ``g_k`` of
its word.

Downlink, per RE and antenna ``a`` of pass ``h``, with layer symbols ``x``::

    y = sum_k w_a[k] x[k]                 exact, F_r = F of antenna a

Egress
------

Each output component with exponent ``F_r`` is first scaled by its gain,
exactly::

    u = y g_k             uplink, layer k, |u| < 2^53
    u = y                 downlink

and then becomes, with ``d = F_r - out_shift``::

    v = RHU(u, d)         when d > 0
    v = u * 2^-d          when d <= 0
    out = sat16(v)

An output that saturates counts once per RE and layer (uplink) or per RE
and antenna (downlink). Layer lanes at or beyond K on the uplink and
antenna lanes at or beyond M on the downlink are 0. An RE flagged excess,
zero-block or aborted has every lane 0.

ZF residual bound
-----------------

For a ZF block with no retry, no dead or weak layer, no failure and no
DMA error, and with a loaded condition number of at most 10^3, the weights
in the store, scaled by their gains and exponents, satisfy ``max |(W H - I)[k][j]|
<= 2^-8``. Every other block is checked bit for bit against the model.
