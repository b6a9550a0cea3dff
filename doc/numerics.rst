Numerics
========

Every result of Lalitpur-MIMO is defined to the bit by the recipe in this
chapter. The reference model follows it with exact integers and with
``fmaf`` under the flush rules below, so its outputs, records and statuses
must equal the RTL's. Where the recipe names an order of operations, that
order is binding. The schedule that the hardware uses is free as long as
every position sees its operations in this order.

The thresholds and constants live in ``rtl/lm_pkg.sv`` and are repeated
here.

Formats
-------

=============================  ==============================================
Quantity                       Format
=============================  ==============================================
Antenna sample, symbol, H      int16 I and Q (I in the low half of a lane)
Gram after loading             exact signed integer, 40 bits
Decomposition, gains, SINR     FP32, round to nearest even, flush to zero
G^-1 into the array            high and low int16 word per component
Weights in the store           int16 I and Q, exponent per word or antenna
Array accumulators             40-bit signed per component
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
0`` (no add), ``delta_1 = 2^-26`` and ``delta_2 = 2^-23``. Dead layers are
not loaded. The loadings do not accumulate.

Cholesky, right-looking in column order, for ``j = 0 .. K-1``::

    d    = A[j][j].re                     (current value)
    fail if not (d >= A_r[j][j].re * 2^-20) or d is not finite
    r_j  = rsqrt(d)
    U[j][i] = mul(A[j][i], r_j)           each component, i = j+1 .. K-1
    A[a][b] = A[a][b] - U[j][b] conj(U[j][a])
                                          j < a <= b < K

``A_r[j][j] * 2^-20`` is an exact scaling. A failed pivot ends the
attempt. If attempt 2 fails too, the block has failed: its G^-1 is all
zero, ``retries = 2`` and the failure flag is set. Otherwise ``retries``
is the number of the attempt that succeeded.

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

``lm_wbuild`` works per block in the normalized scale and keeps ``s`` for
the exponents. ``lam`` is the total loading of the attempt that succeeded,
``lam = cvt(L0) 2^-s`` for ``retries = 0`` and ``add(cvt(L0) 2^-s,
delta_r)`` otherwise, where ``cvt`` rounds an integer to FP32.
``sig = cvt(noise_var) 2^-s`` for every algorithm. For each live layer
``k``, with ``e_j = Ginv[j][k]`` (or its conjugate from the upper
triangle)::

    g    = Ginv[k][k].re
    q    = +0;  for j = 0 .. K-1:  q = fma(e_j.re, e_j.re, q);  q = fma(e_j.im, e_j.im, q)
    mu   = fma(-lam, g, 1.0)
    p    = fma(-lam, q, g)

Uplink. A layer is weak when ``not (mu >= 2^-12)``. For the others::

    gain = recip(mu)
    m2   = mul(mu, mu)
    mm   = fma(-mu, mu, mu)
    dn   = fma(sig, 1.0, -lam)
    den  = fma(dn, p, mm)
    sinr = mul(m2, recip(den))   if den > 0, else +inf
    R[k][j] = mul(gain, Ginv[k][j])       each component, j < K

This one SINR formula covers ZF (``lam = 0`` gives ``1/(sig g)``), MMSE
(``lam = sig`` gives ``mu/(1 - mu)``), RZF and every retried block, because
it counts the bias that the loading leaves in ``W H``.

Downlink. A layer is weak when ``not (p >= g * 2^-12)``. For the others::

    pp   = mul(p, 2.0) if s is odd, else p
    dsc  = rsqrt(pp)
    C[j][k] = mul(dsc, Ginv[j][k])        each component, j < K

so that ``P = H C 2^-floor(s/2)`` has unit power in every column.

A dead or weak layer is excluded: its row of R or column of C is zero and
its record value is 0. The record value of a live layer is ``sinr`` on the
uplink and ``p`` on the downlink. A failed or poisoned block has all of R
or C zero and all record values 0.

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
pass the accumulator holds ``2^(14 - E_k + s) W[k][a]`` for W and ``2^(14 -
E_k + floor(s/2)) P[a][k]`` for P, to within the rounding.

Drain and store words
---------------------

A W word is row-half ``(k, h)``, word index ``2k + h``, lane ``m'`` holds
antenna ``32h + m'``. Its shift is ``sh = fit(S)`` over the 64 components
of its 32 accumulators and each component is stored as ``sat16(RHU(acc,
sh))``. The sideband holds ``base_exp[k] = 14 - E_k + s`` and
``shift[2k + h] = sh``, and the word's exponent is ``F = base_exp[k] -
shift[2k + h]``. Unused words (``k >= K`` or ``32h >= M``) are written as
zero with shift 0.

A P word ``w`` holds antennas ``2w`` (lanes 0 to 15, layer ``k`` in lane
``k``) and ``2w + 1`` (lanes 16 to 31). Before rounding, the 16 layers of
an antenna are brought to the exponent of the largest live layer,
``Emax = max E_k`` over layers with a non-zero column (0 when there is
none)::

    acc'(k) = RHU(acc(k), Emax - E_k)

Then ``sh = fit(S)`` over the 32 components of that antenna and each is
stored as ``sat16(RHU(acc', sh))``. The sideband holds ``base_exp[0] = 14
- Emax + floor(s/2)`` (other entries 0) and ``shift[a] = sh`` per antenna,
and the antenna's exponent is ``F = base_exp[0] - shift[a]``.

The sideband word also carries the record values, the dead and weak masks,
``retries``, the failure and poison flags and ``s``. Its layout is
``sideband_t`` in the package.

Filtering
---------

Uplink, per RE and layer row ``k``, with ``x`` the antenna samples of half
``h`` and ``w`` the stored word ``2k + h``::

    sum_h = sum_m' w[m'] x[m']            exact, w x without conjugate
    F_r   = F_0                           when M <= 32
    F_r   = min(F_0, F_1)
    y     = RHU(sum_0, F_0 - F_r) + RHU(sum_1, F_1 - F_r)     when M > 32

Downlink, per RE and antenna ``a`` of pass ``h``, with layer symbols ``x``::

    y = sum_k w_a[k] x[k]                 exact, F_r = F of antenna a

Egress
------

Each output component with exponent ``F_r`` becomes, with ``d = F_r -
out_shift``::

    v = RHU(y, d)         when d > 0
    v = y * 2^-d          when d <= 0
    out = sat16(v)

An output that saturates counts once per RE and layer (uplink) or per RE
and antenna (downlink). Layer lanes at or beyond K on the uplink and
antenna lanes at or beyond M on the downlink are 0. An RE flagged excess,
zero-block or aborted has every lane 0.

ZF residual bound
-----------------

For a ZF block with no retry, no dead or weak layer, no failure and no
DMA error, and with a loaded condition number of at most 10^3, the weights
in the store, scaled by their exponents, satisfy ``max |(W H - I)[k][j]|
<= 2^-8``. Every other block is checked bit for bit against the model.
