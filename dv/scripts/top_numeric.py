#!/usr/bin/env python3
"""Gains, SINR and column powers of the weights that lm_top applies, measured at its ports on hard channels."""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np

from model_lib import finish, random_h
from top_jobs import ALG_MMSE, ALG_RZF, ALG_ZF, DIR_DL, DIR_UL, USER_ZERO_BLOCK, TopJob, lanes_of, \
    lanes_saturated, lane_values, run_testbench, test_folder

SHAPES = ((64, 16), (16, 4), (8, 2))
IMPULSE = 16384
SYMBOL = 16384
# Both components of a usable output stay below this, clear of the int16 rails
USABLE = 30000
# At this output shift the egress shifts left, so an output is 0 exactly when the weight is 0 and
# saturates otherwise
ZERO_TEST = 127
SINR_TOLERANCE_DB = 1.0
POWER_TOLERANCE_DB = 0.1
GAIN_LIMIT = 0.25
# Extra uplink shifts for the store cases, whose noise variance may be 0, so that the SINR rests on
# off-diagonal entries of W H far below the resolution of shift 13
FINE_SHIFTS = (19, 25, 31, 37, 43)
STORE_SHAPES = ((8, 2, 6), (16, 4, 3), (64, 16, 2))
STORE_DIVISORS = (16, 32, 64, 128)


@dataclass
class Case:
    name: str
    algorithm: int
    h: np.ndarray  # (64, 16, 2) int16
    noise_var: int
    reg_term: int
    divisor: int = 0


def complex_h(h, m, k):
    return h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)


def to_int16(hc, m, k):
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, 0] = np.clip(np.round(hc.real), -32767, 32767)
    h[:m, :k, 1] = np.clip(np.round(hc.imag), -32767, 32767)
    return h


def gram_of(h, m, k):
    hc = complex_h(h, m, k)
    return hc.conj().T @ hc


def unitary(rng, rows, cols):
    q, r = np.linalg.qr(rng.normal(size=(rows, cols)) + 1j * rng.normal(size=(rows, cols)))
    return q * (np.diag(r) / np.abs(np.diag(r)))


# Channels

def conditioned(rng, m, k, target, loaded):
    """H whose Gram has condition number target, or whose MMSE loading gives it. Returns H and that loading."""
    spread = 2.0 * target if loaded else target
    sv = np.sqrt(np.logspace(0.0, -math.log10(spread), k))
    hc = unitary(rng, m, k) @ np.diag(sv) @ unitary(rng, k, k).conj().T
    hc *= 24000.0 / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
    h = to_int16(hc, m, k)
    eigen = np.linalg.eigvalsh(gram_of(h, m, k))
    if not loaded:
        return h, 0
    low, high = 0.0, float(eigen[-1])
    for _ in range(200):
        mid = 0.5 * (low + high)
        if (eigen[-1] + mid) / (eigen[0] + mid) > target:
            low = mid
        else:
            high = mid
    return h, int(round(high))


def zf_noise(h, m, k, best_sinr=1e4):
    """Noise variance that gives the best ZF layer the SINR best_sinr, so that every SINR is well above the
    resolution of the probes."""
    g = np.real(np.diag(np.linalg.pinv(gram_of(h, m, k))))
    return max(1, int(round(1.0 / (best_sinr * np.min(g)))))


def scaled_copy(rng, m, k, divisor):
    """Layer 1 is layer 0 divided by divisor exactly; the other layers are independent."""
    h = random_h(rng, m, k)
    base = rng.integers(-2047, 2048, size=(m, 2)) * 16
    h[:m, 0, :] = base
    h[:m, 1, :] = base // divisor
    return h


def near_copy(rng, m, k, relative):
    h = random_h(rng, m, k, 16000)
    h[:m, 1, :] = np.clip(h[:m, 0, :] + np.round(relative * 16000 * rng.normal(size=(m, 2))), -32767, 32767)
    return h


def cases_for(rng, m, k):
    cases = []

    def add(name, algorithm, h, noise_var, reg_term=0):
        noise_var = int(min(noise_var, 2**32 - 1))
        reg_term = int(min(reg_term, 2**32 - 1))
        if noise_var < 1:
            raise ValueError(f"{name}: noise variance {noise_var}")
        cases.append(Case(name, algorithm, h, noise_var, reg_term))

    for target in (1e4, 1e5, 1e6):
        h, loading = conditioned(rng, m, k, target, loaded=True)
        add(f"MMSE loaded condition {target:.0e}", ALG_MMSE, h, loading)
    for target in (1e4, 1e6):
        h, _ = conditioned(rng, m, k, target, loaded=False)
        add(f"ZF condition {target:.0e}", ALG_ZF, h, zf_noise(h, m, k))

    h = random_h(rng, m, k)
    h[:m, 1, :] = h[:m, 0, :]
    diag = float(np.max(np.real(np.diag(gram_of(h, m, k)))))
    add("MMSE two identical layers", ALG_MMSE, h, round(1e-4 * diag))
    add("RZF two identical layers", ALG_RZF, h, round(1e-4 * diag), round(2e-4 * diag))

    for divisor, name in ((16, "ZF layer 1 = layer 0 / 16"), (4, "ZF layer 1 = layer 0 / 4"),
                          (1, "ZF two identical layers")):
        h = scaled_copy(rng, m, k, divisor)
        diag = float(np.max(np.real(np.diag(gram_of(h, m, k)))))
        add(name, ALG_ZF, h, round(1e-5 * diag))

    for relative in (1e-3, 1e-2):
        h = near_copy(rng, m, k, relative)
        diag = float(np.max(np.real(np.diag(gram_of(h, m, k)))))
        add(f"RZF layer 1 = layer 0 + {relative:g} noise", ALG_RZF, h, round(1e-4 * diag), round(2e-4 * diag))
    return cases


def store_cases(rng):
    """ZF blocks with a faint copy of layer 0 in layer 1, at noise variance 0 and 1, several per shape and
    divisor. The layers are those of the store-rounding case of the design review."""
    cases = []
    for m, k, count in STORE_SHAPES:
        for divisor in STORE_DIVISORS:
            for trial in range(count):
                h = scaled_copy(rng, m, k, divisor)
                for noise_var in (0, 1):
                    name = f"ZF layer 1 = layer 0 / {divisor}, noise {noise_var}, block {trial}"
                    cases.append((Case(name, ALG_ZF, h, noise_var, 0, divisor), m, k))
    return cases


# Probe jobs. Every case runs as several jobs with the same H, one block each, that differ only in
# the output shift, so that every entry is read from a copy in which it neither saturates nor
# loses its low bits.

def block_shape(res):
    nb = min(16, res)
    nt = -(-res // nb)
    return nb, nt


def uplink_shifts(h, m, k, fine=False):
    # A row of W has norm at least 1/||h_k||, so at the top shift the largest entry of the
    # smallest possible row comes out near 8192. The three steps below cover rows 2^18 larger.
    norms = np.sqrt(np.sum(np.abs(complex_h(h, m, k)) ** 2, axis=0))
    top = int(math.floor(math.log2(8192.0 * math.sqrt(m) * float(np.max(norms)) / IMPULSE)))
    shifts = {ZERO_TEST, 13, 7, top, top - 6, top - 12, top - 18}
    if fine:
        shifts |= set(FINE_SHIFTS)
    return sorted(shifts, reverse=True)


def uplink_jobs(rng, case, m, k, fine=False):
    """K REs carrying the columns of H, then M REs with an impulse on one antenna."""
    count = k + m
    nb, nt = block_shape(count)
    lanes = 32 * -(-m // 32)
    res = np.zeros((nt * nb, lanes), dtype=np.uint32)
    res[:, m:] = rng.integers(0, 2**32, size=(nt * nb, lanes - m), dtype=np.uint32)
    for j in range(k):
        res[j, :m] = lanes_of(case.h[:m, j, 0], case.h[:m, j, 1])
    for a in range(m):
        res[k + a, a] = lanes_of(IMPULSE, 0)
    jobs = []
    for shift in uplink_shifts(case.h, m, k, fine):
        jobs.append(TopJob(DIR_UL, case.algorithm, m, k, nb, nb, nt, nt, case.noise_var, case.reg_term, shift,
                           case.h[None].copy(), res.reshape(nt, nb, lanes).copy(), case.name))
    return jobs


def downlink_jobs(rng, case, m, k):
    """K REs with a symbol on one layer."""
    nb, nt = block_shape(k)
    res = rng.integers(0, 2**32, size=(nt * nb, 16), dtype=np.uint32)
    res[:, :k] = 0
    for j in range(k):
        res[j, j] = lanes_of(SYMBOL, 0)
    return [TopJob(DIR_DL, case.algorithm, m, k, nb, nb, nt, nt, case.noise_var, case.reg_term, shift,
                   case.h[None].copy(), res.reshape(nt, nb, 16).copy(), case.name) for shift in (ZERO_TEST, 0, -5)]


def best_reading(copies, rows, cols, scale):
    """Per entry, the value of the copy with the largest shift in which it is usable, and the bound
    of its rounding error. copies holds (shift, outputs) with outputs indexed [RE, lane]."""
    value = np.full((len(rows), len(cols)), np.nan, dtype=complex)
    error = np.full((len(rows), len(cols)), np.nan)
    for shift, outputs in sorted(copies, key=lambda item: -item[0]):
        block = outputs[np.ix_(rows, cols)]
        z = lane_values(block)
        usable = ~lanes_saturated(block) & (np.abs(z.real) <= USABLE) & (np.abs(z.imag) <= USABLE)
        fresh = np.isnan(value) & usable
        value[fresh] = z[fresh] * 2.0**-shift / scale
        # Half an output step in each component, none where the egress shifted left
        error[fresh] = 0.0 if shift == ZERO_TEST else math.sqrt(0.5) * 2.0**-shift / scale
    return value, error


def db(x):
    if x == 0.0:
        return -math.inf
    return 10.0 * math.log10(x) if math.isfinite(x) else math.inf


def db_difference(reported, true):
    if math.isinf(db(reported)) and db(reported) == db(true):
        return 0.0
    return abs(db(reported) - db(true))


# Checks

class Tally:
    def __init__(self):
        self.errors = []
        self.retried = 0
        self.failed = 0
        self.layers = 0
        self.faint = 0
        self.excluded = 0

    def error(self, text):
        self.errors.append(text)
        print(f"  ERROR {text}")


def common_record(label, results, tally):
    first = results[0].records[0]
    for result in results:
        if result.code != 0:
            tally.error(f"{label}: completion code {result.code}")
        record = result.records[0]
        if (record.value_bits != first.value_bits).any() or (record.dead, record.weak, record.retries, record.flags,
                                                             record.s) != (first.dead, first.weak, first.retries,
                                                                           first.flags, first.s):
            tally.error(f"{label}: the copies that differ only in the output shift have different records")
    return first


def block_head(label, record, tally):
    tally.retried += record.retries > 0 and not record.failed
    tally.failed += record.failed
    print(f"{label}: s {record.s}, retries {record.retries}, failed {int(record.failed)}, dead {record.dead:04x}, "
          f"weak {record.weak:04x}")


def failed_block(label, record, results, tally):
    if (record.values != 0.0).any():
        tally.error(f"{label}: failed block with record values")
    for result in results:
        if (lane_values(result.outputs) != 0).any() or not (result.users & USER_ZERO_BLOCK).all():
            tally.error(f"{label}: failed block whose outputs are not zero and flagged zero-block")
            return


def check_uplink(case, m, k, jobs, results, tally, tight_gain=True):
    label = f"UL {m}x{k} {case.name}"
    record = common_record(label, results, tally)
    block_head(label, record, tally)
    if record.failed:
        failed_block(label, record, results, tally)
        return
    copies = [(job.out_shift, result.outputs) for job, result in zip(jobs, results)]
    wh, wh_error = (x.T for x in best_reading(copies, list(range(k)), list(range(k)), 1.0))
    w, w_error = (x.T for x in best_reading(copies, list(range(k, k + m)), list(range(k)), IMPULSE))
    hc = complex_h(case.h, m, k)
    worst_sinr, worst_gain, worst_error = 0.0, 0.0, 0.0
    for layer in range(k):
        reported = record.values[layer]
        if (record.dead >> layer) & 1:
            if reported != 0.0:
                tally.error(f"{label} layer {layer}: dead layer with record value {reported:g}")
            continue
        tally.layers += 1
        if np.isnan(wh[layer]).any() or np.isnan(w[layer]).any():
            tally.error(f"{label} layer {layer}: some probe output saturated in every copy, nothing measured")
            continue
        if (record.weak >> layer) & 1:
            print(f"  layer {layer}: excluded as weak")
            tally.excluded += 1
            if reported != 0.0 or (w[layer] != 0).any():
                tally.error(f"{label} layer {layer}: excluded layer with record value {reported:g} or weights")
            continue
        if not (w[layer] != 0).any():
            tally.error(f"{label} layer {layer}: live layer with all-zero weights reports {db(reported):.2f} dB")
            continue

        signal = abs(wh[layer, layer]) ** 2
        interference = sum(abs(wh[layer, j]) ** 2 for j in range(k) if j != layer)
        noise = case.noise_var * float(np.sum(np.abs(w[layer]) ** 2))
        true_sinr = signal / (interference + noise)
        gain_error = abs(wh[layer, layer] - 1.0)
        limit = GAIN_LIMIT
        if tight_gain and true_sinr > 0:
            limit = min(GAIN_LIMIT, 1.0 / math.sqrt(true_sinr))
        # W H from the impulses and H must agree with the column probes within the rounding of both
        mismatch = np.abs(w[layer] @ hc - wh[layer])
        allowed = w_error[layer] @ np.abs(hc) + wh_error[layer]
        difference = db_difference(reported, true_sinr)
        worst_sinr = max(worst_sinr, difference if math.isfinite(difference) else math.inf)
        worst_gain = max(worst_gain, gain_error / limit)
        worst_error = max(worst_error, gain_error)
        tally.faint += layer == 1
        if layer < 2 or difference > SINR_TOLERANCE_DB or gain_error > limit:
            print(f"  layer {layer}: (WH)kk {wh[layer, layer]:.5f}, SINR true {db(true_sinr):.2f} dB, "
                  f"reported {db(reported):.2f} dB, |(WH)kk - 1| {gain_error:.2e} (limit {limit:.2e})")
        if not difference <= SINR_TOLERANCE_DB:
            tally.error(f"{label} layer {layer}: reported SINR {db(reported):.2f} dB, true {db(true_sinr):.2f} dB")
        if not gain_error <= limit:
            tally.error(f"{label} layer {layer}: |(WH)kk - 1| = {gain_error:.4f}, limit {limit:.4f}")
        if not (mismatch <= 1.001 * allowed + 1e-12).all():
            j = int(np.argmax(mismatch - allowed))
            tally.error(f"{label} layer {layer}: (W H)[{layer}][{j}] from the impulses is {mismatch[j]:.2e} off "
                        f"the column probe, rounding allows {allowed[j]:.2e}")
    print(f"  worst SINR difference {worst_sinr:.3f} dB, worst |(WH)kk - 1| {worst_gain:.3f} of its limit")
    return worst_sinr, worst_error


def check_downlink(case, m, k, jobs, results, tally):
    label = f"DL {m}x{k} {case.name}"
    record = common_record(label, results, tally)
    block_head(label, record, tally)
    if record.failed:
        failed_block(label, record, results, tally)
        return
    copies = [(job.out_shift, result.outputs) for job, result in zip(jobs, results)]
    p = best_reading(copies, list(range(k)), list(range(m)), SYMBOL)[0].T
    powers = []
    for layer in range(k):
        reported = record.values[layer]
        if (record.dead >> layer) & 1:
            if reported != 0.0:
                tally.error(f"{label} layer {layer}: dead layer with record value {reported:g}")
            continue
        tally.layers += 1
        if np.isnan(p[:, layer]).any():
            tally.error(f"{label} layer {layer}: some antenna output saturated in every copy, nothing measured")
            continue
        power = float(np.sum(np.abs(p[:, layer]) ** 2))
        if (record.weak >> layer) & 1:
            tally.error(f"{label} layer {layer}: live layer excluded as weak (column power {power:.5f}, "
                        f"record {reported:g})")
            continue
        powers.append(power)
        if layer < 2 or not abs(db(power)) <= POWER_TOLERANCE_DB:
            print(f"  layer {layer}: column power {power:.5f} ({db(power):+.4f} dB), record {reported:.5g}")
        if not abs(db(power)) <= POWER_TOLERANCE_DB:
            tally.error(f"{label} layer {layer}: column power {db(power):+.3f} dB")
        if not (math.isfinite(reported) and reported > 0.0):
            tally.error(f"{label} layer {layer}: live layer with record value {reported:g}")
    if powers:
        print(f"  column powers {db(min(powers)):+.4f} to {db(max(powers)):+.4f} dB")


def store_summary(plan, worst, tally):
    """Worst figures per shape, divisor and noise variance, and the cover of the store cases."""
    groups = {}
    for (case, m, k, _, _), figures in zip(plan, worst):
        key = (m, k, case.divisor, case.noise_var)
        sinr, gain = groups.get(key, (0.0, 0.0))
        if figures is not None:
            sinr, gain = max(sinr, figures[0]), max(gain, figures[1])
        groups[key] = (sinr, gain)
    for (m, k, divisor, noise_var), (sinr, gain) in sorted(groups.items()):
        print(f"UL {m}x{k} divisor {divisor} noise {noise_var}: worst SINR difference {sinr:.2f} dB, "
              f"worst |(WH)kk - 1| {gain:.4f}")
    # A retry leaves every faint copy measurable, so an excluded layer is counted but not required
    print(f"{tally.excluded} faint layers excluded")
    if not tally.retried or not tally.faint:
        tally.error("cover: the cases gave no retried block or no live faint layer")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("direction", choices=("ul", "dl", "store"))
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--harness", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    direction = DIR_DL if args.direction == "dl" else DIR_UL
    plan = []
    jobs = []
    if args.direction == "store":
        for case, m, k in store_cases(rng):
            made = uplink_jobs(rng, case, m, k, fine=True)
            plan.append((case, m, k, len(jobs), len(made)))
            jobs.extend(made)
    else:
        for m, k in SHAPES:
            for case in cases_for(rng, m, k):
                made = uplink_jobs(rng, case, m, k) if direction == DIR_UL else downlink_jobs(rng, case, m, k)
                plan.append((case, m, k, len(jobs), len(made)))
                jobs.extend(made)

    tally = Tally()
    runner = args.name
    try:
        results = run_testbench(args.harness, runner, args.seed, jobs, test_folder(args.name))
    except RuntimeError as error:
        print(f"FAIL: {error}")
        return 1
    print(f"bit for bit against the reference: {len(jobs)} jobs passed")

    worst = []
    for case, m, k, first, count in plan:
        block_jobs, block_results = jobs[first:first + count], results[first:first + count]
        if args.direction == "store":
            # The turn B_k/A_k of a faint layer's row may exceed 1/sqrt(SINR) at noise 0 or 1, and only
            # its exclusion above 0.25 is specified
            worst.append(check_uplink(case, m, k, block_jobs, block_results, tally, tight_gain=False))
        elif direction == DIR_UL:
            check_uplink(case, m, k, block_jobs, block_results, tally)
        else:
            check_downlink(case, m, k, block_jobs, block_results, tally)

    zf_blocks = [case for case, *_ in plan if case.algorithm == ALG_ZF]
    print(f"{len(plan)} blocks ({len(zf_blocks)} ZF), {tally.layers} live layers measured, "
          f"{tally.retried} retried and {tally.failed} failed blocks")
    if args.direction == "store":
        store_summary(plan, worst, tally)
    elif not tally.retried or not tally.failed:
        tally.error("cover: the cases gave no retried or no failed block")
    return finish(tally, args.name)


if __name__ == "__main__":
    sys.exit(main())
