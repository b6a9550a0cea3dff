#!/usr/bin/env python3
"""Uplink MMSE accuracy of the reference model against a float64 MMSE, per layer."""

import argparse
import math
import sys

import numpy as np

from model_lib import ALG_MMSE, DIR_UL, Model, uplink_exponents

M = 64
K = 16
TARGETS = ((1e3, -40.0), (1e5, -30.0))
FULL_SCALE = 32000.0
SAMPLE_RMS = 3000.0
OUTPUT_LEVEL = 2.0**11


def unitary(rng, rows, cols):
    q, r = np.linalg.qr(rng.normal(size=(rows, cols)) + 1j * rng.normal(size=(rows, cols)))
    return q * (np.diag(r) / np.abs(np.diag(r)))


def constellation(rng, order, count):
    if order == 4:
        points = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / math.sqrt(2)
    else:
        levels = np.array([-3, -1, 1, 3])
        points = (levels[:, None] + 1j * levels[None, :]).ravel() / math.sqrt(10)
    return points[rng.integers(0, len(points), size=count)]


def loading_for(eigen, target):
    """Integer loading that puts the condition number of G + L0 I closest to the target."""
    lo, hi = 0.0, float(eigen[-1])
    for _ in range(200):
        mid = 0.5 * (lo + hi)
        if (eigen[-1] + mid) / (eigen[0] + mid) > target:
            lo = mid
        else:
            hi = mid
    return int(round(hi))


def make_channel(rng, target):
    """int16 H with a loaded Gram condition number near the target, and its MMSE loading."""
    sv = np.sqrt(np.logspace(0.0, -math.log10(2.0 * target), K))
    hc = unitary(rng, M, K) @ np.diag(sv) @ unitary(rng, K, K).conj().T
    hc *= FULL_SCALE / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:M, :K, 0] = np.round(hc.real)
    h[:M, :K, 1] = np.round(hc.imag)
    hi = h[:M, :K, 0].astype(np.float64) + 1j * h[:M, :K, 1]
    gram = hi.conj().T @ hi
    eigen = np.linalg.eigvalsh(gram)
    noise_var = loading_for(eigen, target)
    cond = (eigen[-1] + noise_var) / (eigen[0] + noise_var)
    return h, hi, gram, noise_var, cond


def run_block(model, rng, target, res):
    h, hi, gram, noise_var, cond = make_channel(rng, target)

    # Layer symbols of unit power scaled to the sample level, plus noise of the loading's variance
    orders = rng.choice([4, 16], size=K)
    symbols = np.stack([constellation(rng, int(o), res) for o in orders])
    amplitude = SAMPLE_RMS / math.sqrt(np.mean(np.sum(np.abs(hi) ** 2, axis=1)))
    tx = symbols * amplitude
    noise_power = noise_var * amplitude**2
    noise = math.sqrt(noise_power / 2) * (rng.normal(size=(M, res)) + 1j * rng.normal(size=(M, res)))
    rx = hi @ tx + noise
    x = np.stack([np.round(rx.real), np.round(rx.imag)], axis=-1)
    if np.max(np.abs(x)) >= 32767:
        raise RuntimeError("antenna samples clipped, lower SAMPLE_RMS")
    x = x.astype(np.int16)
    xc = x[..., 0].astype(np.float64) + 1j * x[..., 1]
    out_shift = int(round(math.log2(OUTPUT_LEVEL / amplitude)))

    # Model chain
    a, s, dead = model.gram(h, M, K, ALG_MMSE, noise_var, 0)
    ginv, retries, failed = model.chol(a, K, dead)
    op_hi, op_lo, e = model.post(ginv, K, DIR_UL, s, failed, 0, dead)
    live = model.live_mask(K, dead, failed)
    words, shift, base_exp, value, weak, _, gain = model.build(op_hi, op_lo, h, M, K, DIR_UL, e, s, noise_var, live)
    f_exp = uplink_exponents(shift, base_exp)
    out = np.zeros((K, res), dtype=complex)
    saturated = 0
    for n in range(res):
        y, f_r = model.filter_ul(words, f_exp, M, x[:, n, :])
        for layer in range(K):
            re, sat_re = model.egress(int(y[layer, 0]) * int(gain[layer]), f_r[layer], out_shift)
            im, sat_im = model.egress(int(y[layer, 1]) * int(gain[layer]), f_r[layer], out_shift)
            saturated += sat_re or sat_im
            out[layer, n] = complex(re, im)
    out *= 2.0**-out_shift

    # Unbiased float64 MMSE of the same integers
    ginv_ref = np.linalg.inv(gram + noise_var * np.eye(K))
    bias = 1.0 - noise_var * np.real(np.diag(ginv_ref))
    ref = (ginv_ref @ hi.conj().T @ xc) / bias[:, None]

    signal = np.mean(np.abs(tx) ** 2, axis=1)
    error = np.mean(np.abs(out - ref) ** 2, axis=1)
    flags = dict(retries=retries, failed=failed, dead=dead, weak=weak, saturated=saturated)
    return 10.0 * np.log10(error / signal), cond, flags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--res", type=int, default=256)
    parser.add_argument("--lib", default=None)
    args = parser.parse_args()

    model = Model(args.lib)
    rng = np.random.default_rng(args.seed)
    passed = True
    print(f"{M}x{K} uplink MMSE, {args.channels} channels of {args.res} REs per condition number")
    print("error relative to layer signal power, dB, over every layer of every channel")
    for target, limit in TARGETS:
        errors = []
        conds = []
        events = []
        for _ in range(args.channels):
            db, cond, flags = run_block(model, rng, target, args.res)
            errors.extend(db)
            conds.append(cond)
            if any(flags.values()):
                events.append(flags)
        errors = np.array(errors)
        worst = float(np.max(errors))
        print(f"loaded condition number {min(conds):.3g} to {max(conds):.3g}: "
              f"min {np.min(errors):.1f}, median {np.median(errors):.1f}, "
              f"90th percentile {np.percentile(errors, 90):.1f}, max {worst:.1f}, limit {limit:.0f}")
        for flags in events:
            print(f"  block with {flags}")
        if not worst <= limit:
            print(f"FAIL: worst layer error {worst:.1f} dB is above {limit:.0f} dB at condition number {target:.0e}")
            passed = False
    if not passed:
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
