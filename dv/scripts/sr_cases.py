#!/usr/bin/env python3
"""Directed numeric cases of the second design review, run on the reference model."""

import argparse
import math
import sys

import numpy as np

from model_lib import ALG_RZF, ALG_ZF, DIR_DL, DIR_UL, Model, bits_to_f64, tri_index, tri_to_matrix, weights_ul

RETRY_LOADING = {0: 0.0, 1: 2.0**-26, 2: 2.0**-23}
WEAK_REL = 2.0**-12
ONE = 0x3F800000
SIGN = 0x80000000


class Failure(Exception):
    pass


def complex_h(h, m, k):
    return h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)


def weights_dl(words, shift, base_exp, m, k):
    p = np.zeros((m, k), dtype=complex)
    for ant in range(m):
        f = int(base_exp[0]) - int(shift[ant])
        for layer in range(k):
            lane = 16 * (ant % 2) + layer
            p[ant, layer] = complex(int(words[ant // 2, lane, 0]), int(words[ant // 2, lane, 1])) * 2.0**-f
    return p


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


# Column terms g, q and p of the post-processing, in the model's own FP32 order. The loading must be
# below 2^24 so that its conversion is exact.
def column_terms(model, ginv, k, loading, s, retries, layer):
    lam = f32_bits(loading * 2.0**-s)
    if retries:
        lam = model.fma(lam, ONE, f32_bits(RETRY_LOADING[retries]))
    q = 0
    for j in range(k):
        entry = ginv[tri_index(min(j, layer), max(j, layer))]
        q = model.fma(int(entry[0]), int(entry[0]), q)
        q = model.fma(int(entry[1]), int(entry[1]), q)
    g = int(ginv[tri_index(layer, layer), 0])
    p = model.fma(lam ^ SIGN, q, g)
    return [float(v) for v in bits_to_f64([lam, g, q, p])]


def db(x):
    if x == 0.0:
        return -math.inf
    return 10.0 * math.log10(x) if math.isfinite(x) else math.inf


# SR-3: retried ZF block
# Layer 1 is layer 0 divided by 16, which the decomposition rescues with exactly one retry. Layers 2
# and up are independent.
def zf_retry_h(rng, m, k):
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, :] = rng.integers(-20000, 20001, size=(m, k, 2))
    base = rng.integers(-2047, 2048, size=(m, 2)) * 16
    h[:m, 0, :] = base
    h[:m, 1, :] = base // 16
    return h


def test_sr3(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    m = 32
    for k in (2, 4):
        for trial in range(args.count):
            label = f"K={k} block {trial}"
            h = zf_retry_h(rng, m, k)
            hc = complex_h(h, m, k)
            gram = hc.conj().T @ hc
            noise_var = int(round(1e-5 * np.max(np.real(np.diag(gram)))))

            a, s, dead = model.gram(h, m, k, ALG_ZF, noise_var, 0)
            ginv, retries, failed = model.chol(a, k, dead)
            if dead or retries != 1 or failed:
                raise Failure(f"{label}: expected one retry, got dead {dead:x}, retries {retries}, failed {failed}")
            hi, lo, e, value, weak = model.post(ginv, k, DIR_UL, ALG_ZF, noise_var, 0, s, retries, failed, 0, dead)
            words, shift, base_exp = model.build(hi, lo, h, m, k, DIR_UL, e, s)
            w = weights_ul(words, shift, base_exp, m, k)
            wh = w @ hc

            g = np.real(np.diag(tri_to_matrix(ginv, k)))
            sig = noise_var * 2.0**-s
            lam = RETRY_LOADING[retries]
            record = bits_to_f64(value)
            print(f"sr3 {label}: s {s}, noise_var {noise_var}, retries {retries}, weak mask {weak:x}")

            for layer in range(k):
                zf_db = db(1.0 / (sig * g[layer]))
                p = column_terms(model, ginv, k, 0, s, retries, layer)[3]
                head = f"  layer {layer}: mu {1.0 - lam * g[layer]:.4e}, p {p:.4g}"
                if (weak >> layer) & 1:
                    print(f"{head}, excluded as weak, record {record[layer]:g}")
                    if record[layer] != 0.0 or w[layer].any():
                        errors.append(f"{label} layer {layer}: weak layer has a record value or weights")
                    continue

                signal = abs(wh[layer, layer]) ** 2
                interference = sum(abs(wh[layer, j]) ** 2 for j in range(k) if j != layer)
                noise = noise_var * np.sum(np.abs(w[layer]) ** 2)
                true_sinr = signal / (interference + noise) if signal > 0.0 else 0.0
                true_db = db(true_sinr)
                got_db = db(record[layer])
                print(f"{head}, (WH)kk {wh[layer, layer]:.4f}, SINR true {true_db:.2f} dB, "
                      f"record {got_db:.2f} dB, 1/(sig g) {zf_db:.2f} dB")

                # Half an MCS step, about 1 dB, is what link adaptation can absorb
                if signal == 0.0:
                    errors.append(f"{label} layer {layer}: live layer with all-zero weights reports {got_db:.2f} dB")
                    continue
                if not abs(got_db - true_db) <= 1.0:
                    errors.append(f"{label} layer {layer}: record {got_db:.2f} dB, true SINR {true_db:.2f} dB")
                if layer < 2 and abs(true_db - zf_db) > 2.0 and abs(got_db - zf_db) <= 1.0:
                    errors.append(f"{label} layer {layer}: record {got_db:.2f} dB is the ZF value {zf_db:.2f} dB")

                # The gain error may reach the rms of the residual noise and interference, but not more
                # than 0.25 on a layer that is mostly interference.
                limit = min(0.25, 1.0 / math.sqrt(true_sinr))
                if not abs(wh[layer, layer] - 1.0) <= limit:
                    errors.append(f"{label} layer {layer}: (WH)kk = {wh[layer, layer]:.4f}, limit {limit:.3f}")
    return errors


# SR-4: downlink block with two identical columns
def identical_columns_h(rng, m, k):
    x = rng.normal(size=(m, 2))
    x *= math.sqrt(1.001 * 2.0**30 / np.sum(x**2))
    h = np.zeros((64, 16, 2), dtype=np.int16)
    for layer in range(k):
        h[:m, layer, :] = np.round(x)
    return h


def test_sr4(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    m, k = 32, 2
    for trial in range(args.count):
        label = f"block {trial}"
        h = identical_columns_h(rng, m, k)
        hc = complex_h(h, m, k)
        gram = hc.conj().T @ hc
        reg_term = int(round(2e-4 * gram[0, 0].real))

        a, s, dead = model.gram(h, m, k, ALG_RZF, reg_term, reg_term)
        ginv, retries, failed = model.chol(a, k, dead)
        hi, lo, e, value, weak = model.post(ginv, k, DIR_DL, ALG_RZF, reg_term, reg_term, s, retries, failed, 0, dead)
        words, shift, base_exp = model.build(hi, lo, h, m, k, DIR_DL, e, s)
        p_store = weights_dl(words, shift, base_exp, m, k)
        power = np.sum(np.abs(p_store) ** 2, axis=0)

        # Reference in the normalized scale, where the record value lives
        lam = reg_term * 2.0**-s
        diag = gram[0, 0].real * 2.0**-s
        loaded_inv = np.linalg.inv(gram + reg_term * np.eye(k))
        g_ref = 2.0**s * np.real(np.diag(loaded_inv))
        p_ref = 2.0**s * np.sum(np.abs(hc @ loaded_inv) ** 2, axis=0)
        record = bits_to_f64(value)
        print(f"sr4 {label}: diagonal {diag:.5f}, lam {lam:.4e}, s {s}, retries {retries}, failed {failed}, "
              f"weak mask {weak:x}")

        for layer in range(k):
            _, g, q, p = column_terms(model, ginv, k, reg_term, s, retries, layer)
            exact_weak = not p_ref[layer] >= g_ref[layer] * WEAK_REL
            print(f"  layer {layer}: g {g:.4f} (float64 {g_ref[layer]:.4f}), lam q {lam * q:.4f}, "
                  f"p {p:.5g} (float64 {p_ref[layer]:.5f}), record {record[layer]:.5g}, "
                  f"threshold g 2^-12 {g * WEAK_REL:.5f}, weak {(weak >> layer) & 1} "
                  f"(float64 p gives {int(exact_weak)}), stored column power {power[layer]:.5f}")
            if (weak >> layer) & 1 or record[layer] == 0.0:
                errors.append(f"{label} layer {layer}: excluded as weak")
            if not abs(power[layer] - 1.0) <= 1e-3:
                errors.append(f"{label} layer {layer}: stored column power {power[layer]:.5f}")
        if not abs(power[0] - power[1]) <= 1e-3:
            errors.append(f"{label}: column powers {power[0]:.5f} and {power[1]:.5f} differ")
    return errors


TESTS = {"sr3": test_sr3, "sr4": test_sr4}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("check", choices=sorted(TESTS))
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4)
    parser.add_argument("--lib", default=None)
    args = parser.parse_args()
    try:
        model = Model(args.lib)
        errors = TESTS[args.check](model, args)
    except Failure as error:
        print(f"FAIL: {error}")
        return 1
    for error in errors:
        print(f"FAIL: {error}")
    if errors:
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
