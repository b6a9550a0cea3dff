#!/usr/bin/env python3
"""Directed numeric cases of the weight path, run on the reference model against float64."""

import argparse
import math
import sys

import numpy as np

from accuracy import loading_for
from model_lib import ALG_MMSE, ALG_RZF, ALG_ZF, DIR_DL, DIR_UL, Model, bits_to_f64, random_h, tri_to_matrix, weights_dl, \
    weights_ul


class Failure(Exception):
    pass


def complex_h(h, m, k):
    return h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)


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

            b = model.block(h, m, k, DIR_UL, ALG_ZF, noise_var, 0)
            s, dead, retries, failed, weak = b["s"], b["dead"], b["retries"], b["failed"], b["weak"]
            if dead or retries != 1 or failed:
                raise Failure(f"{label}: expected one retry, got dead {dead:x}, retries {retries}, failed {failed}")
            ginv, value = b["ginv"], b["value"]
            w = weights_ul(b["words"], b["shift"], b["base_exp"], b["gain"], m, k)
            wh = w @ hc

            g = np.real(np.diag(tri_to_matrix(ginv, k)))
            sig = noise_var * 2.0**-s
            record = bits_to_f64(value)
            print(f"sr3 {label}: s {s}, noise_var {noise_var}, retries {retries}, weak mask {weak:x}")

            for layer in range(k):
                zf_db = db(1.0 / (sig * g[layer]))
                head = f"  layer {layer}: g {g[layer]:.4e}"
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

        b = model.block(h, m, k, DIR_DL, ALG_RZF, reg_term, reg_term)
        s, retries, failed, dead, value = b["s"], b["retries"], b["failed"], b["dead"], b["value"]
        p_store = weights_dl(b["words"], b["shift"], b["base_exp"], m, k)
        power = np.sum(np.abs(p_store) ** 2, axis=0)

        # Reference in the normalized scale, where the record value lives
        lam = reg_term * 2.0**-s
        diag = gram[0, 0].real * 2.0**-s
        loaded_inv = np.linalg.inv(gram + reg_term * np.eye(k))
        g_ref = 2.0**s * np.real(np.diag(loaded_inv))
        p_ref = 2.0**s * np.sum(np.abs(hc @ loaded_inv) ** 2, axis=0)
        record = bits_to_f64(value)
        print(f"sr4 {label}: diagonal {diag:.5f}, lam {lam:.4e}, s {s}, retries {retries}, failed {failed}, "
              f"dead mask {dead:x}")

        g = np.real(np.diag(tri_to_matrix(b["ginv"], k)))
        for layer in range(k):
            print(f"  layer {layer}: g {g[layer]:.4f} (float64 {g_ref[layer]:.4f}), "
                  f"record {record[layer]:.5g} (float64 p/g {p_ref[layer] / g_ref[layer]:.5f}), "
                  f"dead {(dead >> layer) & 1}, stored column power {power[layer]:.5f}")
            if (dead >> layer) & 1 or record[layer] == 0.0:
                errors.append(f"{label} layer {layer}: excluded as dead")
            if not abs(power[layer] - 1.0) <= 1e-3:
                errors.append(f"{label} layer {layer}: stored column power {power[layer]:.5f}")
        if not abs(power[0] - power[1]) <= 1e-3:
            errors.append(f"{label}: column powers {power[0]:.5f} and {power[1]:.5f} differ")
    return errors


# Directed channels for the measured factors, checked on the weights as stored. The uplink bounds
# are those of sr3 and the downlink column power is held to 0.1 dB.
SHAPES = ((64, 16), (8, 2))
DL_POWER_DB = 0.1

# Worst margins seen by check_block, for the summary line
worst = {"sinr_db": 0.0, "gain_ratio": 0.0, "power_db": 0.0, "layers": 0, "excluded": 0}


def unitary(rng, rows, cols):
    q, r = np.linalg.qr(rng.normal(size=(rows, cols)) + 1j * rng.normal(size=(rows, cols)))
    return q * (np.diag(r) / np.abs(np.diag(r)))


def to_int16(hc, m, k):
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, 0] = np.round(hc.real)
    h[:m, :k, 1] = np.round(hc.imag)
    return h


def largest_diagonal(h, m, k):
    hc = complex_h(h, m, k)
    return float(np.max(np.sum(np.abs(hc) ** 2, axis=0)))


def check_block(model, label, h, m, k, direction, alg, noise_var, reg_term):
    """Run one block and check it against float64 on its stored weights; returns the error list."""
    errors = []
    b = model.block(h, m, k, direction, alg, noise_var, reg_term)
    hc = complex_h(h, m, k)
    record = bits_to_f64(b["value"])
    weak, dead, live = b["weak"], b["dead"], b["live"]
    print(f"{label}: s {b['s']}, retries {b['retries']}, failed {b['failed']}, dead {dead:x}, weak {weak:x}")

    if b["failed"]:
        if b["words"].any() or record.any():
            errors.append(f"{label}: failed block has weights or record values")
        return b, errors

    if direction == DIR_UL:
        w = weights_ul(b["words"], b["shift"], b["base_exp"], b["gain"], m, k)
        wh = w @ hc
        for layer in range(k):
            if not (live >> layer) & 1 or (weak >> layer) & 1:
                worst["excluded"] += (weak >> layer) & 1
                if record[layer] != 0.0 or w[layer].any():
                    errors.append(f"{label} layer {layer}: excluded layer has a record value or weights")
                continue
            if not w[layer].any():
                errors.append(f"{label} layer {layer}: live layer with all-zero weights reports {db(record[layer]):.2f} dB")
                continue
            signal = abs(wh[layer, layer]) ** 2
            interference = sum(abs(wh[layer, j]) ** 2 for j in range(k) if j != layer)
            noise = noise_var * np.sum(np.abs(w[layer]) ** 2)
            true_sinr = signal / (interference + noise)
            true_db, got_db = db(true_sinr), db(record[layer])
            limit = min(0.25, 1.0 / math.sqrt(true_sinr))
            gain_error = abs(wh[layer, layer] - 1.0)
            worst["layers"] += 1
            worst["sinr_db"] = max(worst["sinr_db"], abs(got_db - true_db))
            worst["gain_ratio"] = max(worst["gain_ratio"], gain_error / limit)
            if layer < 2 or k <= 4:
                print(f"  layer {layer}: (WH)kk {wh[layer, layer]:.5f}, SINR true {true_db:.2f} dB, "
                      f"record {got_db:.2f} dB")
            if not abs(got_db - true_db) <= 1.0:
                errors.append(f"{label} layer {layer}: record {got_db:.2f} dB, true SINR {true_db:.2f} dB")
            if not gain_error <= limit:
                errors.append(f"{label} layer {layer}: (WH)kk = {wh[layer, layer]:.4f}, limit {limit:.3f}")
        return b, errors

    p = weights_dl(b["words"], b["shift"], b["base_exp"], m, k)
    power = np.sum(np.abs(p) ** 2, axis=0)
    for layer in range(k):
        if not (live >> layer) & 1 or (dead >> layer) & 1:
            worst["excluded"] += (live & dead) >> layer & 1
            if p[:, layer].any() or record[layer] != 0.0:
                errors.append(f"{label} layer {layer}: dead layer has a record value or weights")
            continue
        power_db = db(power[layer])
        worst["layers"] += 1
        worst["power_db"] = max(worst["power_db"], abs(power_db))
        if layer < 2 or k <= 4:
            print(f"  layer {layer}: stored column power {power_db:+.4f} dB, record {record[layer]:.5g}")
        if not abs(power_db) <= DL_POWER_DB:
            errors.append(f"{label} layer {layer}: stored column power {power_db:+.3f} dB")
    return b, errors


# Two identical layers, uplink MMSE and downlink RZF at 30 dB
def test_identical(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    for m, k in SHAPES:
        for trial in range(args.count):
            h = random_h(rng, m, k)
            h[:, 1, :] = h[:, 0, :]
            loading = int(round(1e-3 * largest_diagonal(h, m, k)))
            for direction, alg, name in ((DIR_UL, ALG_MMSE, "uplink MMSE"), (DIR_DL, ALG_RZF, "downlink RZF")):
                label = f"identical {name} M={m} K={k} block {trial}"
                errors += check_block(model, label, h, m, k, direction, alg, loading, loading)[1]
    return errors


# Loaded condition numbers 1e4, 1e5 and 1e6, uplink MMSE and downlink RZF
def test_condition(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    for target in (1e4, 1e5, 1e6):
        for m, k in SHAPES:
            for trial in range(args.count):
                sv = np.sqrt(np.logspace(0.0, -math.log10(2.0 * target), k))
                hc = unitary(rng, m, k) @ np.diag(sv) @ unitary(rng, k, k).conj().T
                hc *= 32000.0 / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
                h = to_int16(hc, m, k)
                hq = complex_h(h, m, k)
                eigen = np.linalg.eigvalsh(hq.conj().T @ hq)
                loading = loading_for(eigen, target)
                cond = (eigen[-1] + loading) / (eigen[0] + loading)
                for direction, alg, name in ((DIR_UL, ALG_MMSE, "uplink MMSE"), (DIR_DL, ALG_RZF, "downlink RZF")):
                    label = f"condition {cond:.3g} {name} M={m} K={k} block {trial}"
                    errors += check_block(model, label, h, m, k, direction, alg, loading, loading)[1]
    return errors


# ZF with an exactly singular Gram: layer 1 is layer 0 divided by 16, 4 or 1. The smaller the
# dependent layer, the smaller the retry loading that rescues it; two equal layers fail.
def test_zf_singular(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    for m, k in SHAPES:
        for divisor, retries_expected, failed_expected in ((16, 1, 0), (4, 2, 0), (1, 2, 1)):
            for trial in range(args.count):
                label = f"singular ZF M={m} K={k} divisor {divisor} block {trial}"
                h = random_h(rng, m, k)
                base = rng.integers(-2047, 2048, size=(m, 2)) * 16
                h[:m, 0, :] = base
                h[:m, 1, :] = base // divisor
                noise_var = int(round(1e-5 * largest_diagonal(h, m, k)))
                b, found = check_block(model, label, h, m, k, DIR_UL, ALG_ZF, noise_var, 0)
                if (b["retries"], b["failed"]) != (retries_expected, failed_expected):
                    raise Failure(f"{label}: expected retries {retries_expected} and failed {failed_expected}, "
                                  f"got {b['retries']} and {b['failed']}")
                errors += found
    return errors


# Downlink RZF with two nearly dependent columns and a small regularization
def test_rzf_dependent(model, args):
    rng = np.random.default_rng(args.seed)
    errors = []
    for m, k in SHAPES:
        for spread in (1e-2, 1e-3):
            for trial in range(args.count):
                label = f"dependent RZF M={m} K={k} spread {spread:g} block {trial}"
                h = random_h(rng, m, k)
                hc = complex_h(h, m, k)
                column = hc[:, 0] + spread * 20000.0 * (rng.normal(size=m) + 1j * rng.normal(size=m))
                hc[:, 1] = column * (30000.0 / np.max(np.abs(np.concatenate([column.real, column.imag]))))
                h = to_int16(hc, m, k)
                reg_term = int(round(1e-5 * largest_diagonal(h, m, k)))
                errors += check_block(model, label, h, m, k, DIR_DL, ALG_RZF, reg_term, reg_term)[1]
    return errors


# ZF with a faint copy of layer 0 and no noise variance. A row here cancels strongly against H, so
# any rounding of the stored weights beyond the measured rows t would move W H by about as much as
# the rounding of t itself. The record must stay within 1 dB of the SINR of the stored weights
# (word g_k 2^-F) and the gain error within 0.25.
STORE_CASES = ((8, 2, 64), (64, 16, 32))


def test_store_rounding(model, args):
    errors = []
    for m, k, divisor in STORE_CASES:
        rng = np.random.default_rng(args.seed)
        worst_db = worst_gain = worst_measured = 0.0
        for trial in range(args.count):
            label = f"faint copy ZF M={m} K={k} divisor {divisor} block {trial}"
            h = random_h(rng, m, k)
            base = rng.integers(-2047, 2048, size=(m, 2)) * 16
            h[:m, 0, :] = base
            h[:m, 1, :] = base // divisor
            b = model.block(h, m, k, DIR_UL, ALG_ZF, 0, 0)
            if b["failed"]:
                continue
            hc = complex_h(h, m, k)
            wh = weights_ul(b["words"], b["shift"], b["base_exp"], b["gain"], m, k) @ hc
            acc = model.block_acc(b["hi"], b["lo"], h, m, k, DIR_UL)
            t, _ = model.rows(acc, m, k, b["live"])
            diag = model.sums(t, h, m, k, DIR_UL, b["live"])[0]
            th = (t[:k, :m, 0].astype(np.float64) + 1j * t[:k, :m, 1].astype(np.float64)) @ hc
            record = bits_to_f64(b["value"])

            for layer in range(2):
                if not (b["live"] >> layer) & 1 or (b["weak"] >> layer) & 1:
                    continue
                signal = abs(wh[layer, layer]) ** 2
                interference = sum(abs(wh[layer, j]) ** 2 for j in range(k) if j != layer)
                true_db = db(signal / interference) if interference > 0.0 else math.inf
                got_db = db(record[layer])
                error_db = abs(got_db - true_db) if math.isfinite(true_db) and math.isfinite(got_db) else 0.0
                if math.isfinite(true_db) != math.isfinite(got_db):
                    error_db = math.inf
                gain = abs(wh[layer, layer] - 1.0)
                measured = abs(th[layer, layer] / int(diag[layer]) - 1.0)
                worst_db = max(worst_db, error_db)
                worst_gain = max(worst_gain, gain)
                worst_measured = max(worst_measured, measured)
                if not error_db <= 1.0:
                    errors.append(f"{label} layer {layer}: record {got_db:.2f} dB, SINR of the stored weights "
                                  f"{true_db:.2f} dB")
                if not gain <= 0.25:
                    errors.append(f"{label} layer {layer}: stored |(WH)kk - 1| = {gain:.4f}, "
                                  f"measured on t {measured:.4f}")
        print(f"store_rounding M={m} K={k} divisor {divisor}: worst record error {worst_db:.2f} dB, "
              f"worst stored |(WH)kk - 1| {worst_gain:.4f}, worst on the measured rows {worst_measured:.4f}")
    return errors


TESTS = {
    "sr3": test_sr3,
    "sr4": test_sr4,
    "identical": test_identical,
    "condition": test_condition,
    "zf_singular": test_zf_singular,
    "rzf_dependent": test_rzf_dependent,
    "store_rounding": test_store_rounding,
}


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
    if worst["layers"]:
        print(f"{args.check}: {worst['layers']} layers checked, {worst['excluded']} live layers excluded, "
              f"worst |SINR error| {worst['sinr_db']:.3f} dB, worst |(WH)kk - 1| {worst['gain_ratio']:.3f} "
              f"of its limit, worst |column power| {worst['power_db']:.4f} dB")
    for error in errors:
        print(f"FAIL: {error}")
    if errors:
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
