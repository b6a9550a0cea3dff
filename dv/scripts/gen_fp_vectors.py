#!/usr/bin/env python3
"""Expected values for the FP32 FMA and SFU testbenches, computed with Berkeley SoftFloat."""

import argparse
import math
import random
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

QNAN = 0x7FC00000
ONE = 0x3F800000
HALF = 0x3F000000
NEG_ZERO = 0x80000000
SIGN = 0x80000000
PINF = 0x7F800000
MIN_NORMAL = 0x00800000
MAX_NORMAL = 0x7F7FFFFF

RECIP = 0
RSQRT = 1


# Bit-level helpers
def exp_of(x):
    return (x >> 23) & 0xFF


def frac_of(x):
    return x & 0x7FFFFF


def is_nan(x):
    return exp_of(x) == 0xFF and frac_of(x) != 0


def make(sign, biased_exp, frac):
    return (sign << 31) | (biased_exp << 23) | frac


def to_sf(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def to_fraction(x):
    """Exact value of a finite binary32 pattern."""
    e = exp_of(x)
    f = frac_of(x)
    if e == 0:
        value = Fraction(f, 1 << 149)
    else:
        value = Fraction((1 << 23) | f) * Fraction(2) ** (e - 150)
    return -value if x & SIGN else value


def flush(x):
    return x & SIGN if exp_of(x) == 0 else x


def fma(a, b, c):
    """fmaf with subnormal inputs and results flushed and NaNs made canonical."""
    result = from_sf(sf.f32_mul_add(to_sf(flush(a)), to_sf(flush(b)), to_sf(flush(c))))
    if is_nan(result):
        return QNAN
    return flush(result)


def f64_to_f32(value):
    return from_sf(sf.f64_to_f32(sf.Float64.from_float(value)))


def f32_to_f64(x):
    return struct.unpack(">f", x.to_bytes(4, "big"))[0]


# Random operands
def rand_normal(rng, lo=1, hi=254, sign=None):
    s = rng.getrandbits(1) if sign is None else sign
    return make(s, rng.randint(lo, hi), rng.getrandbits(23))


def rand_short(rng, lo=1, hi=254):
    """Normal with few significant bits, for exact results and ties."""
    bits = rng.randint(0, 6)
    frac = 0
    for _ in range(bits):
        frac |= 1 << rng.randint(0, 22)
    return make(rng.getrandbits(1), rng.randint(lo, hi), frac)


def clamp_exp(e):
    return min(max(e, 1), 254)


def product_exp(a, b):
    """Biased exponent near the product a * b, unclamped."""
    return exp_of(a) + exp_of(b) - 127


def random_fma(rng):
    kind = rng.random()
    if kind < 0.08:
        return rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)
    if kind < 0.40:
        a = rand_normal(rng, 40, 214)
        b = rand_normal(rng, 40, 214)
        spread = int(rng.choice([rng.gauss(0, 4), rng.gauss(0, 15), rng.uniform(-80, 80)]))
        c = rand_normal(rng, clamp_exp(product_exp(a, b) + spread), clamp_exp(product_exp(a, b) + spread))
        return a, b, c
    if kind < 0.55:
        a = rand_normal(rng, 40, 214)
        b = rand_normal(rng, 40, 214)
        p = fma(a, b, NEG_ZERO)
        if exp_of(p) in (0, 0xFF):
            return a, b, p
        ulps = rng.choice([0, 0, 0, 1, -1, 2, -2, rng.randint(-1000, 1000)])
        c = (p ^ SIGN) + ulps
        if exp_of(c) in (0, 0xFF):
            c = p ^ SIGN
        return a, b, c
    if kind < 0.70:
        ea = rng.randint(1, 120)
        target = rng.randint(-40, 10)
        eb = clamp_exp(target + 127 - ea + 127)
        a = rand_normal(rng, ea, ea)
        b = rand_normal(rng, eb, eb)
        pe = product_exp(a, b)
        choice = rng.random()
        if choice < 0.3:
            c = rng.choice([0, NEG_ZERO])
        elif choice < 0.6:
            c = rand_normal(rng, clamp_exp(pe - 3), clamp_exp(pe + 3))
        elif choice < 0.8:
            c = rand_normal(rng, 1, 3)
        else:
            c = rng.getrandbits(1) << 31 | rng.getrandbits(23)
        return a, b, c
    if kind < 0.80:
        a = rand_normal(rng, 120, 254)
        b = rand_normal(rng, clamp_exp(254 - exp_of(a) + 127 - 2), clamp_exp(254 - exp_of(a) + 127 + 1))
        c = rand_normal(rng, 200, 254)
        return a, b, c
    if kind < 0.92:
        a = rand_short(rng, 60, 190)
        b = rand_short(rng, 60, 190)
        pe = product_exp(a, b)
        c = rand_short(rng, clamp_exp(pe - 30), clamp_exp(pe + 30))
        return a, b, c
    a = rand_normal(rng)
    b = rand_normal(rng)
    c = rand_normal(rng)
    return a, b, c


# Directed FMA cases
def window_cases(rng, count):
    """Operands whose exact result lies in [2^-126 - 2^-150, 2^-126 - 2^-151), both signs."""
    low = Fraction(2) ** -126 - Fraction(2) ** -150
    high = Fraction(2) ** -126 - Fraction(2) ** -151
    found = []

    # Product alone, a * b + (-0)
    while len(found) < count // 2:
        ma = rng.randint(1 << 23, (1 << 24) - 1)
        mb = -(-((1 << 47) - (1 << 24)) // ma)
        if mb >= 1 << 24:
            continue
        ea = rng.randint(1, 126)
        eb = 127 - ea
        if not 1 <= eb <= 254:
            continue
        a = make(0, ea, ma - (1 << 23))
        b = make(0, eb, mb - (1 << 23))
        if low <= to_fraction(a) * to_fraction(b) < high:
            sign = rng.getrandbits(1)
            found.append((a ^ (sign << 31), b, NEG_ZERO))

    # Product plus a normal addend
    while len(found) < count:
        c = rand_normal(rng, 1, 3)
        target = low + (high - low) * Fraction(rng.randint(0, 1 << 20), 1 << 20)
        need = target - to_fraction(c)
        if need == 0:
            continue
        a = rand_normal(rng, 40, 100, sign=0)
        b_approx = abs(need / to_fraction(a))
        b = f64_to_f32(float(b_approx)) | ((need < 0) << 31)
        if exp_of(b) in (0, 0xFF):
            continue
        for delta in (-2, -1, 0, 1, 2):
            bb = b + delta
            exact = to_fraction(a) * to_fraction(bb) + to_fraction(c)
            if low <= exact < high:
                sign = rng.getrandbits(1) << 31
                found.append((a ^ sign, bb, c ^ sign))
                break
    return found


def directed_fma(rng):
    cases = []
    small = [0, NEG_ZERO, ONE, ONE ^ SIGN, 0x40000000, 0xC0400000]
    for a in small:
        for b in small:
            for c in small:
                cases.append((a, b, c))

    nans = [QNAN, 0x7F800001, 0xFFC00000, 0x7FBFFFFF, 0xFFFFFFFF]
    infs = [PINF, PINF ^ SIGN]
    others = [0, NEG_ZERO, ONE, ONE ^ SIGN, MAX_NORMAL, 0x00000001, 0x807FFFFF]
    for x in nans + infs:
        for y in nans + infs + others:
            for z in nans + infs + others:
                if rng.random() < 0.4:
                    cases.append((x, y, z))
                    cases.append((y, x, z))
                    cases.append((z, y, x))

    # Subnormal inputs count as zeros
    subnormals = [0x00000001, 0x007FFFFF, 0x80000001, 0x807FFFFF, 0x00400000, 0x80400000]
    for s in subnormals:
        for other in [ONE, ONE ^ SIGN, MAX_NORMAL, 0x7E800000, 0, NEG_ZERO, MIN_NORMAL]:
            cases.append((s, other, ONE))
            cases.append((other, s, NEG_ZERO))
            cases.append((other, s, 0))
            cases.append((other, ONE, s))
            cases.append((s, s, s))

    # Results below 2^-126, both signs
    for ea in range(1, 127):
        eb = 127 - ea - rng.randint(0, 3)
        if 1 <= eb <= 254:
            for sign in (0, 1):
                a = make(sign, ea, rng.getrandbits(23))
                b = make(0, eb, rng.getrandbits(23))
                cases.append((a, b, rng.choice([0, NEG_ZERO])))
                cases.append((a, b, make(sign ^ 1, 1, rng.getrandbits(23))))

    # The underflow window and its edges
    cases.extend(window_cases(rng, 400))
    tiny = make(0, 52, 0)
    for sign in (0, 1):
        s = sign << 31
        for b_frac, b_exp in [(0, 51), (0x400000, 51), (0x7FFFFF, 51), (0, 52), (1, 52), (2, 52), (0x400000, 50)]:
            cases.append((tiny ^ s, make(1, b_exp, b_frac), MIN_NORMAL ^ s))
        cases.append((MIN_NORMAL ^ s, ONE, 0))
        cases.append((MIN_NORMAL ^ s, HALF, 0))
        cases.append((make(sign, 63, 0x7FFFFF), make(0, 63, 0x7FFFFF), NEG_ZERO))
        cases.append((make(sign, 63, 0x7FFFFF), make(0, 64, 0x7FFFFF), NEG_ZERO))

    # Overflow and the largest finite result
    for sign in (0, 1):
        s = sign << 31
        cases.append((MAX_NORMAL ^ s, 0x40000000, 0))
        cases.append((MAX_NORMAL ^ s, ONE, MAX_NORMAL ^ s))
        cases.append((MAX_NORMAL ^ s, ONE, make(sign, 103, 0)))
        cases.append((MAX_NORMAL ^ s, ONE, make(sign, 104, 0)))
        cases.append((MAX_NORMAL ^ s, ONE, make(sign, 103, 1)))
        cases.append((MAX_NORMAL ^ s, ONE, make(sign ^ 1, 103, 0)))
        cases.append((make(sign, 200, 0x7FFFFF), make(0, 181, 0x7FFFFF), 0))
        cases.append((make(sign, 200, 0), make(0, 181, 0), MAX_NORMAL ^ SIGN))

    # Exact cancellation gives +0
    for _ in range(300):
        a = rand_short(rng, 60, 190)
        b = rand_short(rng, 60, 190)
        p = fma(a, b, NEG_ZERO)
        cases.append((a, b, p ^ SIGN))
        cases.append((a ^ SIGN, b, p))
        cases.append((a, b ^ SIGN, p))
    for x in [ONE, MAX_NORMAL, MIN_NORMAL, 0x12345678]:
        cases.append((x, ONE, x ^ SIGN))
        cases.append((x ^ SIGN, ONE, x))

    # Massive cancellation leaves the rounding error of the product
    for _ in range(600):
        a = rand_normal(rng, 60, 190)
        b = rand_normal(rng, 60, 190)
        p = fma(a, b, NEG_ZERO)
        if exp_of(p) not in (0, 0xFF):
            cases.append((a, b, p ^ SIGN))
            cases.append((a, b, (p ^ SIGN) + 1))
            cases.append((a, b, (p ^ SIGN) - 1))

    # Far-apart exponents, both orders and signs
    for gap in list(range(20, 60)) + [70, 80, 100, 150, 200]:
        for sign in (0, 1):
            c = make(sign, 127, 0)
            for b_frac in (0, 1, 0x400000, 0x7FFFFF):
                cases.append((make(sign ^ 1, clamp_exp(127 - gap), 0), make(0, 127, b_frac), c))
                cases.append((make(sign ^ 1, 127, b_frac), make(0, clamp_exp(127 - gap), 0), make(sign, 127, 0x7FFFFF)))
                cases.append((make(sign, 127, 0), make(0, 127, b_frac), make(sign ^ 1, clamp_exp(127 - gap), b_frac)))
                cases.append((make(sign, 127, 0), make(0, 127, b_frac), make(sign, clamp_exp(127 - gap), b_frac)))

    # Addend just above the product, where the alignment is pinned
    for gap in range(20, 34):
        for _ in range(40):
            sign = rng.getrandbits(1)
            a = rand_normal(rng, 100, 150)
            b = rand_normal(rng, 100, 150)
            pe = product_exp(a, b)
            c_frac = rng.choice([0, 0x7FFFFF, 1, rng.getrandbits(23)])
            c = make(sign, clamp_exp(pe + gap), c_frac)
            cases.append((a, b, c))

    # Ties around 1.0 with a tiny product
    for b_exp, b_frac in [(102, 0), (101, 0), (103, 0), (102, 1), (101, 0x7FFFFF), (78, 0)]:
        for c in (ONE, ONE ^ SIGN, 0x3F800001, 0x3FFFFFFF):
            cases.append((make(1, b_exp, b_frac), ONE, c))
            cases.append((make(0, b_exp, b_frac), ONE, c))

    # Powers of two
    for _ in range(400):
        a = make(rng.getrandbits(1), rng.randint(1, 254), 0)
        b = make(rng.getrandbits(1), rng.randint(1, 254), 0)
        c = make(rng.getrandbits(1), rng.randint(1, 254), rng.choice([0, 0, rng.getrandbits(23)]))
        cases.append((a, b, c))
    return cases


def write_fma(args):
    rng = random.Random(args.seed)
    vectors = directed_fma(rng)
    directed = len(vectors)
    for _ in range(args.count):
        vectors.append(random_fma(rng))
    window_hits = 0
    with open(args.out, "w") as out:
        for a, b, c in vectors:
            r = fma(a, b, c)
            fa, fb, fc = flush(a), flush(b), flush(c)
            if r == MIN_NORMAL | (r & SIGN) and all(exp_of(x) != 0xFF for x in (fa, fb, fc)):
                exact = abs(to_fraction(fa) * to_fraction(fb) + to_fraction(fc))
                if Fraction(2) ** -126 - Fraction(2) ** -150 <= exact < Fraction(2) ** -126 - Fraction(2) ** -151:
                    window_hits += 1
            out.write(f"{a:08x} {b:08x} {c:08x} {r:08x}\n")
    print(f"fma: {directed} directed and {args.count} random vectors, {window_hits} in the underflow window")
    if window_hits < 100:
        sys.exit("fma: too few vectors in the underflow window")


# SFU recipe
def rn8(value):
    mant, exp = math.frexp(value)
    rounded = round(mant * 256.0)
    if rounded == 256:
        return exp, 0
    return exp - 1, rounded - 128


RECIP_TABLE = [rn8(1.0 / (1.0 + (2 * i + 1) / 128.0)) for i in range(64)]
RSQRT_TABLE = [[rn8(1.0 / math.sqrt(2.0**p * (1.0 + (2 * i + 1) / 128.0))) for i in range(64)] for p in (0, 1)]


def half(y):
    assert exp_of(y) != 0xFF
    return fma(y, HALF, NEG_ZERO)


def sfu(op, x):
    x = flush(x)
    sign = x >> 31
    e = exp_of(x)
    if is_nan(x):
        return QNAN
    if op == RECIP:
        if e == 0:
            return PINF | (sign << 31)
        if e == 0xFF or e >= 253:
            return sign << 31
        seed_exp, seed_frac = RECIP_TABLE[frac_of(x) >> 17]
        y = make(sign, 127 + seed_exp - (e - 127), seed_frac << 16)
        for _ in range(2):
            t = fma(y, ONE, NEG_ZERO)
            err = fma(x ^ SIGN, t, ONE)
            y = fma(y, err, y)
        return y
    if e == 0:
        return PINF
    if sign:
        return QNAN
    if e == 0xFF:
        return 0
    unbiased = e - 127
    parity = unbiased % 2
    q = (unbiased - parity) // 2
    seed_exp, seed_frac = RSQRT_TABLE[parity][frac_of(x) >> 17]
    y = make(0, 127 + seed_exp - q, seed_frac << 16)
    for _ in range(2):
        t = fma(y, y, NEG_ZERO)
        err = fma(x ^ SIGN, t, ONE)
        y = fma(half(y), err, y)
    return y


def reference(op, x):
    """Correctly rounded result from binary64, for the error report."""
    value = f32_to_f64(x)
    return f64_to_f32(1.0 / value if op == RECIP else 1.0 / math.sqrt(value))


def ulp_distance(y, ref):
    if (y ^ ref) & SIGN:
        return abs(y & ~SIGN) + abs(ref & ~SIGN)
    return abs(y - ref)


def directed_sfu(rng):
    cases = []
    specials = [0, NEG_ZERO, PINF, PINF ^ SIGN, QNAN, 0x7F800001, 0xFFC00000, 0x00000001, 0x807FFFFF, 0x00400000]
    for op in (RECIP, RSQRT):
        for x in specials:
            cases.append((op, x))
        for e in range(1, 255):
            for sign in (0, 1):
                cases.append((op, make(sign, e, 0)))
                cases.append((op, make(sign, e, 0x7FFFFF)))
        for x in [MIN_NORMAL, MAX_NORMAL, MIN_NORMAL ^ SIGN, MAX_NORMAL ^ SIGN, 0x7E800000, 0x7E7FFFFF, 0xFE800000]:
            cases.append((op, x))
        for frac in (0x7FFC00, 0x7FFC10, 0x7FFC11, 0x7FFC12, 0x7FFFFE):
            cases.append((op, make(0, 252, frac)))
            cases.append((op, make(1, 252, frac)))
        for e in (125, 126, 127, 128, 1, 2, 253, 254):
            for i in range(64):
                for low in (0, 0x1FFFF, rng.getrandbits(17)):
                    cases.append((op, make(0, e, (i << 17) | low)))
            cases.append((op, make(1, e, rng.getrandbits(23))))
    return cases


def random_sfu(rng):
    op = rng.getrandbits(1)
    kind = rng.random()
    if kind < 0.05:
        return op, rng.getrandbits(32)
    if kind < 0.70:
        return op, make(0, rng.randint(1, 254), rng.getrandbits(23))
    if kind < 0.90:
        return op, make(rng.getrandbits(1), rng.randint(1, 254), rng.getrandbits(23))
    return op, make(0, rng.randint(100, 154), rng.getrandbits(23))


def sfu_vectors(seed, count):
    rng = random.Random(seed)
    vectors = directed_sfu(rng)
    directed = len(vectors)
    for _ in range(count):
        vectors.append(random_sfu(rng))
    return vectors, directed


def write_sfu(args):
    vectors, directed = sfu_vectors(args.seed, args.count)
    with open(args.out, "w") as out:
        for op, x in vectors:
            out.write(f"{op:x} {x:08x} {sfu(op, x):08x}\n")
    print(f"sfu: {directed} directed and {args.count} random vectors")


def check_accuracy(args):
    """Largest error of the recipe against the correctly rounded result, in ulp."""
    vectors, _ = sfu_vectors(args.seed, args.count)
    worst = {RECIP: (0, 0), RSQRT: (0, 0)}
    exact = {RECIP: 0, RSQRT: 0}
    counts = {RECIP: 0, RSQRT: 0}
    recip_flushed = []
    rsqrt_top = (0, 0)
    for op, x in vectors:
        fx = flush(x)
        e = exp_of(fx)
        if e in (0, 0xFF) or (op == RSQRT and fx & SIGN) or (op == RECIP and e >= 253):
            continue
        y = sfu(op, x)
        distance = ulp_distance(y, reference(op, fx))
        if op == RECIP and y & ~SIGN == 0:
            recip_flushed.append(fx)
        elif op == RSQRT and e >= 253:
            rsqrt_top = max(rsqrt_top, (distance, fx))
        else:
            counts[op] += 1
            exact[op] += distance == 0
            worst[op] = max(worst[op], (distance, fx))

    failed = False
    for op, name, bound in ((RECIP, "recip", args.max_ulp_recip), (RSQRT, "rsqrt", args.max_ulp_rsqrt)):
        distance, x = worst[op]
        share = 100.0 * exact[op] / max(counts[op], 1)
        print(f"{name}: max error {distance} ulp over {counts[op]} inputs, {share:.1f} % correctly rounded (worst x = {x:08x})")
        if counts[op] == 0 or distance > bound:
            print(f"{name}: error exceeds {bound} ulp")
            failed = True
    if recip_flushed:
        low = min(x & ~SIGN for x in recip_flushed)
        print(f"recip: {len(recip_flushed)} inputs flushed to zero, |x| from {low:08x} up to 2^126")
    print(f"rsqrt: max error {rsqrt_top[0]} ulp for x >= 2^126 (x = {rsqrt_top[1]:08x})")
    if failed:
        sys.exit(1)
    print("TEST PASSED sfu_accuracy")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["fma", "sfu", "accuracy"])
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int)
    parser.add_argument("--max-ulp-recip", type=int, default=1)
    parser.add_argument("--max-ulp-rsqrt", type=int, default=1)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        sys.exit("softfloat rounding mode is not nearest-even")

    if args.kind != "accuracy" and args.out is None:
        sys.exit(f"{args.kind}: --out is required")
    if args.kind == "fma":
        args.count = 100000 if args.count is None else args.count
        write_fma(args)
    elif args.kind == "sfu":
        args.count = 50000 if args.count is None else args.count
        write_sfu(args)
    else:
        args.count = 50000 if args.count is None else args.count
        check_accuracy(args)


if __name__ == "__main__":
    main()
