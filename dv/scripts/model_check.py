#!/usr/bin/env python3
"""Self-tests of the reference model's unit routines through its shared library."""

import argparse
import math
import random
import struct
import sys

import numpy as np
import softfloatpy as sf

from model_lib import ALG_MMSE, ALG_RZF, ALG_ZF, DIR_DL, DIR_UL, Model, bits_to_f64, egress_recipe, finish, random_h, \
    rhu, tri_index, tri_to_matrix, uplink_gain, weights_ul

QNAN = 0x7FC00000
ONE = 0x3F800000
NEG_ZERO = 0x80000000
SIGN = 0x80000000
PINF = 0x7F800000
MIN_NORMAL = 0x00800000
MAX_NORMAL = 0x7F7FFFFF


class Failure(Exception):
    pass


def fail(message):
    raise Failure(message)


# FP32 reference with Berkeley SoftFloat
def exp_of(x):
    return (x >> 23) & 0xFF


def is_nan(x):
    return exp_of(x) == 0xFF and (x & 0x7FFFFF) != 0


def flush(x):
    return x & SIGN if exp_of(x) == 0 else x


def to_sf(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def bits(value):
    """FP32 pattern of a Python float that binary32 holds exactly."""
    pattern = struct.unpack(">I", struct.pack(">f", value))[0]
    if struct.unpack(">f", struct.pack(">I", pattern))[0] != value:
        raise ValueError(f"{value!r} is not a binary32 value")
    return pattern


def value_of(x):
    return struct.unpack(">f", struct.pack(">I", x))[0]


def ref_fma(a, b, c):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    result = from_sf(sf.f32_mul_add(to_sf(flush(a)), to_sf(flush(b)), to_sf(flush(c))))
    return QNAN if is_nan(result) else flush(result)


def ref_mul(a, b):
    return ref_fma(a, b, NEG_ZERO)


def rn8(value):
    mant, exp = math.frexp(value)
    return math.ldexp(round(mant * 256.0), exp - 8)


TR = [rn8(1.0 / (1.0 + (2 * i + 1) / 128.0)) for i in range(64)]
TS = [[rn8(1.0 / math.sqrt(2.0**p * (1.0 + (2 * i + 1) / 128.0))) for i in range(64)] for p in (0, 1)]


def ref_recip(x):
    x = flush(x)
    if is_nan(x):
        return QNAN
    sign = x & SIGN
    if exp_of(x) == 0:
        return sign | PINF
    if exp_of(x) == 0xFF:
        return sign
    e = exp_of(x) - 127
    if e >= 126:
        return sign
    seed = TR[(x & 0x7FFFFF) >> 17] * 2.0**-e
    y = sign | bits(seed)
    for _ in range(2):
        err = ref_fma(x ^ SIGN, y, ONE)
        y = ref_fma(y, err, y)
    return y


def ref_rsqrt(x):
    x = flush(x)
    if is_nan(x):
        return QNAN
    if x & 0x7FFFFFFF == 0:
        return PINF
    if x & SIGN:
        return QNAN
    if x == PINF:
        return 0
    e = exp_of(x) - 127
    p = e % 2
    q = (e - p) // 2
    y = bits(TS[p][(x & 0x7FFFFF) >> 17] * 2.0**-q)
    for _ in range(2):
        t = ref_mul(y, y)
        err = ref_fma(x ^ SIGN, t, ONE)
        y = ref_fma(bits(value_of(y) / 2.0), err, y)
    return y


def make(sign, biased, frac):
    return (sign << 31) | (biased << 23) | frac


def rand_normal(rng, lo=1, hi=254):
    return make(rng.getrandbits(1), rng.randint(lo, hi), rng.getrandbits(23))


# FMA
def fma_vectors(rng, count):
    specials = [0, NEG_ZERO, ONE, ONE | SIGN, PINF, PINF | SIGN, QNAN, 0x7F800001, 0xFFC12345, MIN_NORMAL,
                MIN_NORMAL | SIGN, MAX_NORMAL, MAX_NORMAL | SIGN, 0x00000001, 0x807FFFFF, 0x00400000,
                bits(0.5), bits(2.0), bits(-3.0)]
    vectors = []
    for a in specials:
        for b in specials:
            for c in specials:
                vectors.append((a, b, c))

    # Underflow window: results just below 2^-126 that IEEE rounds up to 2^-126 are kept
    two_m126 = MIN_NORMAL
    vectors.append((bits(4095 * 2.0**-75), bits(4097 * 2.0**-75), 0))   # 2^-126 - 2^-150, tie to 2^-126
    vectors.append((bits(-2.0**-75), bits(2.0**-76), two_m126))           # 2^-126 - 2^-151
    vectors.append((bits(-2.0**-75), bits(2.0**-75), two_m126))           # 2^-126 - 2^-150
    vectors.append((bits(-2.0**-75), bits(1.5 * 2.0**-75), two_m126))     # below the window, flushed
    vectors.append((bits(-2.0**-74), bits(2.0**-75), two_m126))           # 2^-126 - 2^-149, flushed
    vectors.append((bits(2.0**-75), bits(2.0**-76), two_m126 | SIGN))     # negative side
    for _ in range(2000):
        # c = +-2^-126 and a product of -(2^-151 .. 2^-149) of random sign pattern
        sign = rng.getrandbits(1)
        c = two_m126 | (sign << 31)
        a = make(sign ^ 1, 127 - 75 + rng.choice([0, -1]), rng.getrandbits(23))
        b = make(0, 127 - 75 - rng.randint(0, 1), rng.getrandbits(23))
        vectors.append((a, b, c))
    for _ in range(2000):
        # Products in the subnormal range with a small or zero addend
        a = make(rng.getrandbits(1), rng.randint(1, 60), rng.getrandbits(23))
        b = make(rng.getrandbits(1), rng.randint(40, 90), rng.getrandbits(23))
        c = rng.choice([0, NEG_ZERO, make(rng.getrandbits(1), rng.randint(1, 3), rng.getrandbits(23))])
        vectors.append((a, b, c))

    for n in range(count):
        kind = n % 4
        if kind == 0:
            vectors.append((rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)))
        elif kind == 1:
            vectors.append((rand_normal(rng), rand_normal(rng), rand_normal(rng)))
        elif kind == 2:
            # Cancellation: c close to -a*b
            a = rand_normal(rng, 64, 190)
            b = rand_normal(rng, 64, 190)
            prod = ref_mul(a, b)
            if exp_of(prod) in (0, 0xFF):
                prod = ONE
            c = (prod ^ SIGN) + rng.randint(-3, 3)
            vectors.append((a, b, c & 0xFFFFFFFF))
        else:
            vectors.append((rand_normal(rng, 1, 12), rand_normal(rng, 100, 140), rand_normal(rng, 1, 30)))
    return vectors


def test_fma(model, args):
    rng = random.Random(args.seed)
    vectors = fma_vectors(rng, args.count)
    kept_window = 0
    for a, b, c in vectors:
        got = model.fma(a, b, c)
        want = ref_fma(a, b, c)
        if got != want:
            fail(f"lm_fma({a:08x}, {b:08x}, {c:08x}) = {got:08x}, SoftFloat gives {want:08x}")
        if want & 0x7FFFFFFF == MIN_NORMAL:
            kept_window += 1
    if model.fma(bits(-2.0**-75), bits(2.0**-76), MIN_NORMAL) != MIN_NORMAL:
        fail("2^-126 - 2^-151 must round to 2^-126 and be kept")
    if model.fma(bits(-2.0**-74), bits(2.0**-75), MIN_NORMAL) != 0:
        fail("2^-126 - 2^-149 is subnormal and must be flushed to +0")
    print(f"fma: {len(vectors)} vectors equal to SoftFloat, {kept_window} results at +-2^-126")


# Reciprocal and inverse square root
def ulp_error(got, exact):
    if got == exact:
        return 0.0
    ulp = 2.0 ** (math.frexp(exact)[1] - 24)
    return abs(value_of(got) - exact) / ulp


def test_sfu(model, args):
    rng = random.Random(args.seed)
    inputs = [0, NEG_ZERO, PINF, PINF | SIGN, QNAN, 0xFF800001, 0x00000001, 0x807FFFFF, MIN_NORMAL,
              MAX_NORMAL, ONE | SIGN, bits(2.0**126), bits(2.0**126) | SIGN, bits(2.0**125), bits(2.0**-125)]
    for e in (-126, -125, -64, -2, -1, 0, 1, 2, 63, 100, 124, 125, 126, 127):
        for index in range(64):
            for low in (0, 0x1FFFF, rng.getrandbits(17)):
                inputs.append(make(0, e + 127, (index << 17) | low))
                inputs.append(make(1, e + 127, (index << 17) | low))
    for _ in range(args.count):
        inputs.append(rand_normal(rng))
        inputs.append(rng.getrandbits(32))

    worst_recip = 0.0
    worst_rsqrt = 0.0
    flushed = 0
    for x in inputs:
        got = model.recip(x)
        want = ref_recip(x)
        if got != want:
            fail(f"lm_recip({x:08x}) = {got:08x}, recipe in SoftFloat gives {want:08x}")
        got = model.rsqrt(x)
        want = ref_rsqrt(x)
        if got != want:
            fail(f"lm_rsqrt({x:08x}) = {got:08x}, recipe in SoftFloat gives {want:08x}")
        # Between 2^125 and 2^126 the last iterate can dip below 2^-126 and is flushed
        e = exp_of(x) - 127
        if 0 < exp_of(x) < 0xFF and e < 126:
            if e == 125 and model.recip(x) & 0x7FFFFFFF == 0:
                flushed += 1
            elif e <= 125:
                worst_recip = max(worst_recip, ulp_error(model.recip(x), 1.0 / value_of(x)))
            if not x & SIGN:
                worst_rsqrt = max(worst_rsqrt, ulp_error(model.rsqrt(x), 1.0 / math.sqrt(value_of(x))))

    if model.rsqrt(ONE) != ONE:
        print(f"note: rsqrt(1.0) = {model.rsqrt(ONE):08x}")
    print(f"sfu: {len(inputs)} inputs equal to the recipe, worst error below 2^126: "
          f"recip {worst_recip:.3f} ulp, rsqrt {worst_rsqrt:.3f} ulp; "
          f"{flushed} reciprocals of inputs in [2^125, 2^126) flushed to zero")


# Decomposition
def complex_h(h, m, k):
    return h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)


def check_gram(model, h, m, k, alg, noise_var):
    a, s, dead = model.gram(h, m, k, alg, noise_var, 0)
    hc = complex_h(h, m, k)
    g = hc.conj().T @ hc
    live = [j for j in range(k) if not (dead >> j) & 1]
    loaded = g + (noise_var if alg == ALG_MMSE else 0) * np.eye(k)
    expected = np.zeros((k, k), dtype=complex)
    for row in live:
        for col in live:
            expected[row, col] = loaded[row, col] / 2.0**s
    for j in range(k):
        if (dead >> j) & 1:
            expected[j, j] = 1.0
    got = tri_to_matrix(a, k)
    if not np.allclose(got, expected, rtol=2.0**-23, atol=0):
        fail(f"Gram conversion is off by {np.max(np.abs(got - expected)):.3e}")
    if live and not 1.0 <= np.max(np.real(np.diag(got))[live]) < 2.0:
        fail("largest live diagonal is not in [1, 2)")
    beyond = [a[tri_index(r, c)] for r in range(16) for c in range(r, 16) if c >= k]
    if any(v.any() for v in beyond):
        fail("Gram positions at or beyond K are not zero")
    return a, s, dead, got


def test_decomp(model, args):
    rng = np.random.default_rng(args.seed)

    # Random well-conditioned matrices
    worst = 0.0
    for trial in range(args.count):
        m = int(rng.choice([8, 16, 32, 48, 64]))
        k = int(rng.integers(1, min(m, 16) + 1))
        if m < 2 * k:
            m = min(64, 8 * ((2 * k + 7) // 8))
        h = random_h(rng, m, k)
        noise_var = int(rng.integers(0, 1 << 24))
        a, s, dead, a_full = check_gram(model, h, m, k, ALG_MMSE, noise_var)
        ginv, retries, failed = model.chol(a, k, dead)
        if retries or failed:
            fail(f"trial {trial}: well-conditioned block retried ({retries}) or failed ({failed})")
        ginv_full = tri_to_matrix(ginv, k)
        residual = np.max(np.abs(ginv_full @ a_full - np.eye(k)))
        worst = max(worst, residual)
        if residual > 1e-4:
            fail(f"trial {trial}: max |G^-1 A - I| = {residual:.3e} at M={m} K={k}")
        for j in range(16):
            if ginv[tri_index(j, j), 1] != 0:
                fail(f"trial {trial}: G^-1 diagonal {j} has imaginary part {ginv[tri_index(j, j), 1]:08x}")
    print(f"decomp: {args.count} random blocks, worst max |G^-1 A - I| = {worst:.2e}")

    # Retry outcomes of a ZF block whose second layer is c times the first
    outcomes = {}
    for label, scale, want in (("independent", None, (0, 0)), ("c = 1/16", 16, (1, 0)),
                               ("c = 1/4", 4, (2, 0)), ("c = 1", 1, (2, 1))):
        for k in (2, 4):
            for trial in range(8):
                m = 32
                h = random_h(rng, m, k)
                if scale is not None:
                    base = rng.integers(-2047, 2048, size=(m, 2)) * 16
                    h[:m, 0, :] = base
                    h[:m, 1, :] = base // scale
                a, s, dead, _ = check_gram(model, h, m, k, ALG_ZF, 0)
                ginv, retries, failed = model.chol(a, k, dead)
                if (retries, failed) != want:
                    fail(f"{label}, K={k}, trial {trial}: retries {retries}, failed {failed}, expected {want}")
                if failed and ginv.any():
                    fail(f"{label}: a failed block must have an all-zero G^-1")
        outcomes[label] = want
    print("decomp: retry outcomes " + ", ".join(f"{k}: retries {v[0]} failed {v[1]}" for k, v in outcomes.items()))

    # Dead layer and a poisoned block
    m, k = 16, 4
    h = random_h(rng, m, k)
    h[:, 2, :] = 0
    a, s, dead, _ = check_gram(model, h, m, k, ALG_MMSE, 1000)
    if dead != 0b0100:
        fail(f"dead mask {dead:04x}, expected 0004")
    ginv, retries, failed = model.chol(a, k, dead)
    if retries or failed:
        fail("block with a dead layer retried or failed")
    diag = bits_to_f64(ginv[tri_index(2, 2)])
    others = [ginv[tri_index(min(2, j), max(2, j))] for j in range(k) if j != 2]
    if any(bits_to_f64(v).any() for v in others):
        fail("dead layer row of G^-1 is not zero")
    print(f"decomp: dead layer G^-1 diagonal = {float(diag[0])!r}")
    a, s, dead, _ = check_gram(model, h, m, k, ALG_ZF, 0)
    a_p, s_p, dead_p = model.gram(h, m, k, ALG_ZF, 0, 0, poison=1)
    if dead_p != 0:
        fail("a poisoned block must not report dead layers")
    ginv, retries, failed = model.chol(a_p, k, 0, poison=1)
    if retries or failed:
        fail("a poisoned block must run once without pivot checks")


# ZF residual bound
def test_zf(model, args):
    rng = np.random.default_rng(args.seed)
    worst = 0.0
    worst_case = None
    for trial in range(args.count):
        m = int(rng.choice([16, 24, 32, 40, 48, 56, 64]))
        k = int(rng.integers(1, min(m, 16) + 1))
        target = 10.0 ** rng.uniform(0.0, 3.0)
        while True:
            u, _ = np.linalg.qr(rng.normal(size=(m, k)) + 1j * rng.normal(size=(m, k)))
            v, _ = np.linalg.qr(rng.normal(size=(k, k)) + 1j * rng.normal(size=(k, k)))
            sv = np.sqrt(np.logspace(0.0, -math.log10(target), k))
            hc = u @ np.diag(sv) @ v.conj().T
            hc *= 30000.0 / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
            h = np.zeros((64, 16, 2), dtype=np.int16)
            h[:m, :k, 0] = np.round(hc.real)
            h[:m, :k, 1] = np.round(hc.imag)
            hi = complex_h(h, m, k)
            if np.linalg.cond(hi.conj().T @ hi) <= 1e3:
                break
        a, s, dead = model.gram(h, m, k, ALG_ZF, 0, 0)
        ginv, retries, failed = model.chol(a, k, dead)
        op_hi, op_lo, e = model.post(ginv, k, DIR_UL, s, failed, 0, dead)
        live = model.live_mask(k, dead, failed)
        words, shift, base_exp, value, weak, _, gain = model.build(op_hi, op_lo, h, m, k, DIR_UL, e, s, 0, live)
        if dead or retries or failed or weak:
            fail(f"trial {trial}: clean ZF block at M={m} K={k} was not clean "
                 f"(dead {dead:x}, retries {retries}, failed {failed}, weak {weak:x})")
        w = weights_ul(words, shift, base_exp, gain, m, k)
        residual = np.max(np.abs(w @ hi - np.eye(k)))
        if residual > worst:
            worst = residual
            worst_case = (m, k, target)
        if residual > 2.0**-8:
            fail(f"trial {trial}: max |W H - I| = {residual:.3e} > 2^-8 at M={m} K={k}, cond {target:.0f}")
    print(f"zf: {args.count} clean ZF blocks, worst max |W H - I| = {worst:.3e} "
          f"(2^{math.log2(worst):.1f}) at M={worst_case[0]} K={worst_case[1]} cond {worst_case[2]:.0f}")


# Downlink precoder columns
def test_precoder(model, args):
    rng = np.random.default_rng(args.seed)
    worst_power = 0.0
    worst_shape = 0.0
    for trial in range(args.count):
        m = int(rng.choice([8, 16, 32, 40, 64]))
        k = int(rng.integers(1, min(m, 16) + 1))
        h = random_h(rng, m, k, amplitude=int(rng.choice([300, 3000, 30000])))
        hc = complex_h(h, m, k)
        gram = hc.conj().T @ hc
        alg = int(rng.choice([ALG_MMSE, ALG_RZF]))
        loading = int(min(2**32 - 1, np.real(np.trace(gram)) / k * 10.0 ** rng.uniform(-4, -1)))
        noise_var, reg_term = (loading, 0) if alg == ALG_MMSE else (int(rng.integers(0, 1 << 20)), loading)
        a, s, dead = model.gram(h, m, k, alg, noise_var, reg_term)
        ginv, retries, failed = model.chol(a, k, dead)
        op_hi, op_lo, e = model.post(ginv, k, DIR_DL, s, failed, 0, dead)
        live = model.live_mask(k, dead, failed)
        words, shift, base_exp, value, weak, unpowered, gain = model.build(op_hi, op_lo, h, m, k, DIR_DL, e, s,
                                                                           noise_var, live, ginv)
        if dead or unpowered or retries or failed or weak:
            fail(f"trial {trial}: random downlink block was not clean")
        p = np.zeros((m, k), dtype=complex)
        for ant in range(m):
            f = int(base_exp[0]) - int(shift[ant])
            for layer in range(k):
                lane = 16 * (ant % 2) + layer
                p[ant, layer] = complex(int(words[ant // 2, lane, 0]), int(words[ant // 2, lane, 1])) * 2.0**-f
        for ant in range(m, 64):
            if words[ant // 2, 16 * (ant % 2):16 * (ant % 2) + 16].any() or shift[ant]:
                fail(f"trial {trial}: antenna {ant} at or beyond M is not zero")
        power = np.sum(np.abs(p) ** 2, axis=0)
        ref = hc @ np.linalg.inv(gram + loading * np.eye(k))
        ref /= np.sqrt(np.sum(np.abs(ref) ** 2, axis=0))
        worst_power = max(worst_power, np.max(np.abs(power - 1.0)))
        worst_shape = max(worst_shape, np.max(np.abs(p - ref)))
        if np.max(np.abs(power - 1.0)) > 1e-3 or np.max(np.abs(p - ref)) > 1e-3:
            fail(f"trial {trial}: column power {power}, max |P - P_ref| {np.max(np.abs(p - ref)):.2e}")
        sideband = [value[j] for j in range(k)]
        if any(v == 0 for v in sideband):
            fail(f"trial {trial}: a live layer has record value 0")
    print(f"precoder: {args.count} blocks, worst |column power - 1| = {worst_power:.2e}, "
          f"worst |P - P_ref| = {worst_shape:.2e}")


# Store words, gains and the filter and egress ranges
FULL = 32768


def fit_int(values):
    largest = max((v if v >= 0 else -(v + 1)) for v in values)
    return max(0, largest.bit_length() - 15)


def sat16_int(value):
    return max(-FULL, min(FULL - 1, value))


def split_factor(bits, layer, k):
    """Significand m_k and exponent x_k of f_k, (0, 0) for an unusable factor."""
    biased = (int(bits) >> 23) & 0xFF
    if layer >= k or biased in (0, 0xFF) or int(bits) & SIGN:
        return 0, 0
    return (1 << 23) | (int(bits) & 0x7FFFFF), biased - 127


def expected_store(t, factor, m, k, direction):
    """Store words, shifts, base exponents and gains as the Store words section gives them."""
    words = np.zeros((32, 32, 2), dtype=np.int64)
    shift = np.zeros(64, dtype=np.int64)
    base_exp = np.zeros(16, dtype=np.int64)
    gain = np.zeros(16, dtype=np.int64)
    parts = [split_factor(factor[layer], layer, k) for layer in range(16)]
    if direction == DIR_UL:
        for layer, (mant, expo) in enumerate(parts):
            g, expo = uplink_gain(mant, expo)
            gain[layer] = g
            base_exp[layer] = 15 - expo if g else 15
            if g and layer < k:
                for ant in range(m):
                    words[2 * layer + ant // 32, ant % 32] = t[layer, ant]
        return words, shift, base_exp, gain
    xmax = max((expo for mant, expo in parts if mant), default=0)
    base_exp[0] = 23 - xmax
    for ant in range(64):
        aligned = [rhu(int(t[layer, ant, part]) * mant, xmax - expo)
                   for layer, (mant, expo) in enumerate(parts) for part in range(2)]
        sh = fit_int(aligned)
        shift[ant] = sh
        for index, value in enumerate(aligned):
            words[ant // 2, 16 * (ant % 2) + index // 2, index % 2] = sat16_int(rhu(value, sh))
    return words, shift, base_exp, gain


def egress_ref(u, f_r, out_shift):
    out, saturated = egress_recipe(u, f_r - out_shift)
    return out, int(saturated)


def check_egress(model, u, f_r, out_shift, label):
    got = model.egress(u, f_r, out_shift)
    want = egress_ref(u, f_r, out_shift)
    if tuple(got) != want:
        fail(f"{label}: egress of u {u}, F_r {f_r}, out_shift {out_shift} is {got}, expected {want}")


def extreme_samples(words, m, layer):
    """The four sample vectors that drive the real and imaginary sums of one row to their extremes."""
    out = []
    for part in range(2):
        for sign in (1, -1):
            x = np.zeros((64, 2), dtype=np.int16)
            for ant in range(m):
                wr, wi = (sign * int(v) for v in words[2 * layer + ant // 32, ant % 32])
                # real part wr xr - wi xi, imaginary part wr xi + wi xr
                coeff_r, coeff_i = (wr, -wi) if part == 0 else (wi, wr)
                x[ant, 0] = FULL - 1 if coeff_r > 0 else -FULL
                x[ant, 1] = FULL - 1 if coeff_i > 0 else -FULL
            out.append(x)
    return out


def store_block(model, h, m, k, direction, alg, noise_var, reg_term, label, stats):
    b = model.block(h, m, k, direction, alg, noise_var, reg_term)
    acc = model.block_acc(b["hi"], b["lo"], h, m, k, direction)
    t, z = model.rows(acc, m, k, b["live"])
    sums = model.sums(t, h, m, k, direction, b["live"])
    factor = model.factors(sums, k, direction, noise_var, b["live"], z, b["e"], b["s"])[0]
    want = expected_store(t, factor, m, k, direction)
    for name, got, expected in zip(("words", "shift", "base_exp", "gain"),
                                   (b["words"], b["shift"], b["base_exp"], b["gain"]), want):
        if not np.array_equal(np.asarray(got, dtype=np.int64), expected):
            fail(f"{label}: {name} differ from the Store words section")
    if not np.array_equal(model.store(t, factor, m, k, direction)[3], b["gain"]):
        fail(f"{label}: store() and build() gains differ")

    if direction == DIR_DL:
        if b["gain"].any():
            fail(f"{label}: downlink gain is not 0")
        f_exp = [int(b["base_exp"][0]) - int(b["shift"][ant]) for ant in range(m)]
        if b["live"] & ~b["dead"]:
            stats["dl_base"].update([int(b["base_exp"][0])])
            stats["dl_shift"].update([int(max(b["shift"]))])
            stats["dl_f"].update(f_exp)
        return

    live = [layer for layer in range(k) if b["gain"][layer]]
    for layer in range(16):
        g, base = int(b["gain"][layer]), int(b["base_exp"][layer])
        if g == 0:
            if base != 15 or b["words"][2 * layer:2 * layer + 2].any():
                fail(f"{label} layer {layer}: a layer without gain has base_exp {base} or words")
            continue
        if not (1 << 15 <= g < 1 << 16 and 15 <= base <= 53):
            fail(f"{label} layer {layer}: gain {g} or base_exp {base} out of range")
        mant, expo = split_factor(factor[layer], layer, k)
        error = abs(g * 2.0**-base - mant * 2.0 ** (expo - 23)) / (mant * 2.0 ** (expo - 23))
        stats["scale_error"] = max(stats["scale_error"], error)
        if error > 2.0**-16:
            fail(f"{label} layer {layer}: g 2^(x' - 15) is off f_k by {error:.3e}")
        stats["base"].update([base])
    if b["shift"].any():
        fail(f"{label}: uplink shift is not 0")
    if not live:
        return

    # Extreme samples on the row with the largest weights
    f_exp = np.array([int(b["base_exp"][w // 2]) - int(b["shift"][w]) for w in range(32)], dtype=np.int32)
    row = max(live, key=lambda layer: np.abs(b["words"][2 * layer:2 * layer + 2].astype(np.int64)).sum())
    for x in extreme_samples(b["words"], m, row):
        y, f_r = model.filter_ul(b["words"], f_exp, m, x)
        for layer in live:
            for part in range(2):
                value = int(y[layer, part])
                u = value * int(b["gain"][layer])
                stats["y"] = max(stats["y"], abs(value))
                stats["u"] = max(stats["u"], abs(u))
                if not (abs(value) <= 1 << 37 and abs(u) < 1 << 53):
                    fail(f"{label} layer {layer}: y {value}, u {u} out of range")
                for out_shift in (int(f_r[layer]) - 20, int(f_r[layer]) - 8, int(f_r[layer]) + 1,
                                  int(f_r[layer]) + 30, -128, 127):
                    check_egress(model, u, int(f_r[layer]), max(-128, min(127, out_shift)), label)


def test_store(model, args):
    from collections import Counter

    rng = np.random.default_rng(args.seed)
    stats = dict(scale_error=0.0, y=0, u=0, base=Counter(), carry_base=Counter(), dl_base=Counter(), dl_shift=Counter(), dl_f=Counter())

    # Random blocks over shapes, algorithms, amplitudes and loadings
    for trial in range(args.count):
        m = int(rng.choice(range(8, 65, 8)))
        k = int(rng.integers(1, min(m, 16) + 1))
        amplitude = int(rng.choice([1, 3, 40, 3000, 32767]))
        h = random_h(rng, m, k, amplitude)
        if rng.random() < 0.1:
            h[:, int(rng.integers(0, k)), :] = 0
        direction = DIR_UL if trial % 4 else DIR_DL
        alg = int(rng.choice([ALG_MMSE, ALG_ZF, ALG_RZF]))
        noise_var = int(rng.choice([0, 1, int(rng.integers(0, 1 << 32))]))
        reg_term = int(rng.integers(0, 1 << 32))
        store_block(model, h, m, k, direction, alg, noise_var, reg_term, f"trial {trial}", stats)

    # Directed extremes: full-scale rows of one layer, and equal layers at both ends of the input range
    for power in range(16):
        value = min(1 << power, FULL - 1)
        for m in (8, 64):
            h = np.zeros((64, 16, 2), dtype=np.int16)
            h[:m, 0, 0] = -value
            h[:m, 0, 1] = value
            store_block(model, h, m, 1, DIR_UL, ALG_ZF, 0, 0, f"constant column 2^{power} M={m}", stats)
            h[:m, 0, 0] = -FULL
            h[:m, 0, 1] = -FULL
            store_block(model, h, m, 1, DIR_UL, ALG_ZF, 0, 0, f"column -2^15 M={m}", stats)
    for amplitude in (1, 32767):
        h = random_h(rng, 64, 16, amplitude)
        for direction in (DIR_UL, DIR_DL):
            store_block(model, h, 64, 16, direction, ALG_MMSE, (1 << 32) - 1, 0, f"largest loading {amplitude}",
                        stats)

    # Gain carry: m_k within 2^7 of 2^24 rounds to 2^16, which becomes 2^15 with x'_k = x_k + 1
    t = np.zeros((16, 64, 2), dtype=np.int16)
    t[:, :, :] = rng.integers(-FULL, FULL, size=(16, 64, 2))
    carries = 0
    for expo in (-38, -20, -1):
        for frac in (0x7FFFFF, 0x7FFF80, 0x7FFF7F, 0x000000, 0x00007F, 0x000080):
            factor = np.zeros(16, dtype=np.uint32)
            factor[:] = ((expo + 127) << 23) | frac
            factor[15] = ONE
            words, shift, base_exp, gain = model.store(t, factor, 64, 16, DIR_UL)
            want = expected_store(t, factor, 64, 16, DIR_UL)
            for name, got, expected in zip(("words", "shift", "base_exp", "gain"), (words, shift, base_exp, gain),
                                           want):
                if not np.array_equal(np.asarray(got, dtype=np.int64), expected):
                    fail(f"carry case 2^{expo} fraction {frac:06x}: {name} differ from the Store words section")
            carry = (1 << 23 | frac) >= (1 << 24) - 128
            if carry:
                carries += 1
            if int(gain[0]) != (1 << 15 if carry else rhu(1 << 23 | frac, 8)) or \
                    int(base_exp[0]) != 15 - expo - carry or int(gain[15]) != 1 << 15 or int(base_exp[15]) != 15:
                fail(f"carry case 2^{expo} fraction {frac:06x}: gain {gain[0]}, base_exp {base_exp[0]}")
            stats["carry_base"].update([int(base_exp[0])])

    # Egress over the whole range of u, F_r and out_shift
    for trial in range(args.count * 20):
        u = int(rng.integers(-(1 << 53) + 1, 1 << 53)) >> int(rng.integers(0, 54))
        check_egress(model, u, int(rng.integers(-1, 54)), int(rng.integers(-128, 128)), f"egress {trial}")
    for u in (-(1 << 53) + 1, (1 << 53) - 1, -1, 1, 0):
        for f_r in (-1, 15, 53):
            for out_shift in (-128, -1, 0, 14, 15, 16, 52, 53, 54, 127):
                check_egress(model, u, f_r, out_shift, "egress corner")

    print(f"store: {args.count} random blocks and the directed ones; uplink base_exp {min(stats['base'])} to "
          f"{max(stats['base'])} on blocks, {min(stats['carry_base'])} to {max(stats['carry_base'])} on the set "
          f"factors, worst |g 2^(x' - 15) / f_k - 1| = 2^{math.log2(stats['scale_error']):.2f}, "
          f"largest |y| = {stats['y']} (2^37 = {1 << 37}), largest |u| = 2^{math.log2(stats['u']):.4f}, "
          f"{carries} carry cases")
    print(f"store: downlink base_exp {min(stats['dl_base'])} to {max(stats['dl_base'])}, largest shift "
          f"{max(stats['dl_shift'])}, F {min(stats['dl_f'])} to {max(stats['dl_f'])}")


TESTS = {"fma": test_fma, "sfu": test_sfu, "decomp": test_decomp, "zf": test_zf, "precoder": test_precoder,
         "store": test_store}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("check", choices=sorted(TESTS))
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--lib", default=None)
    args = parser.parse_args()
    errors = []
    try:
        model = Model(args.lib)
        TESTS[args.check](model, args)
    except Failure as error:
        errors.append(error)
    return finish(errors, args.name)


if __name__ == "__main__":
    sys.exit(main())
