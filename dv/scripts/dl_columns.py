#!/usr/bin/env python3
"""Downlink columns that the arithmetic cannot hold: faint copies and ordinary blocks through lm_top."""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np

from model_lib import ALG_MMSE, ALG_RZF, ALG_ZF, DIR_DL, Model, finish, tri_to_matrix, weights_dl
from top_jobs import DIR_DL as JOB_DL, TopJob, lanes_of, run_testbench, test_folder
from dl_direction import (BOUND_SHIFT, bound, complex_h, db, direction_error, read_precoder, reference, run_probes,
                          unitary)

SHAPES = ((64, 16), (32, 8), (16, 4), (8, 2))
NAMES = {ALG_MMSE: "MMSE", ALG_ZF: "ZF", ALG_RZF: "RZF"}

# Completion flags and record bits (Interface, sections Completion ring and Block record)
FLAG_DEAD = 1 << 0
FLAG_WEAK = 1 << 1
FLAG_RETRIED = 1 << 2
RECORD_DOWNLINK = 1 << 2

POWER_TOLERANCE_DB = 0.1

# Column tests (Numerics, section Downlink column tests): a live column is weak with fewer than
# DL_COL_BITS significant bits in its built column or a squared spread above DL_SPREAD_MAX
BITS_THRESHOLD = 7
RATIO_THRESHOLD_LOG2 = 36.0
# The design forms the ratio in FP32 with |re| + |im|; closer than this to the threshold the float64
# prediction is not called
RATIO_MARGIN_LOG2 = 0.05

# Faint copies
RESCUED_DIVISOR = 16
FAINT_DIVISOR = 1024
FAINT_LOADING_LOG2 = -15.5
# A weaker layer 0 leaves its copy fewer bits in the built column
FAINT_LEVELS = (1, 2, 4)
SPREAD_DIVISORS = (64, 256, 1024)
SPREAD_LOADING_LOG2 = (-20, -19, -18, -17, -16, -15)
# Strong copies keep enough bits and are judged by the squared spread alone
STRONG_DIVISORS = (1, 2, 4)
GROUPS = {"rescued": f"ZF, copy over {RESCUED_DIVISOR}, rescued by a retry",
          "faint": f"RZF 2^{FAINT_LOADING_LOG2:g}, copy over {FAINT_DIVISOR}",
          "spread": "RZF 2^-20 to 2^-15, copies over 64 to 1024",
          "strong": "RZF 2^-20 to 2^-15, copies over 1 to 4"}
FAINT_TRIALS = 2

# Ordinary blocks
TARGET_ENDS = (1e3, 1e5)
ORDINARY_ALGORITHMS = (ALG_MMSE, ALG_RZF, ALG_ZF)
ORDINARY_SHAPES = ((64, 16), (64, 8), (32, 16), (32, 8), (16, 16), (16, 4), (8, 8), (8, 2))
ORDINARY_PEAKS = (32000, 4000, 1000)
SYMBOL_LEVEL = 4096


@dataclass
class Case:
    label: str
    group: str
    algorithm: int
    m: int
    k: int
    h: np.ndarray  # (64, 16, 2) int16
    noise_var: int
    reg_term: int










def largest_diagonal(h, m, k):
    return float(np.max(np.sum(np.abs(complex_h(h, m, k)) ** 2, axis=0)))


# Faint copies: layer 1 is exactly layer 0 over the divisor, with layer 0 on a grid of the divisor

def copy_channel(rng, m, k, divisor, level=1):
    """Layer 0 spans 1/level of full scale."""
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, :] = rng.integers(-20000, 20001, size=(m, k, 2))
    grid = max(16, divisor)
    span = 32767 // grid // level
    base = rng.integers(-span, span + 1, size=(m, 2)) * grid
    h[:m, 0, :] = base
    h[:m, 1, :] = base // divisor
    return h


def faint_cases(seed):
    rng = np.random.default_rng(seed)
    cases = []
    for m, k in SHAPES:
        for trial in range(FAINT_TRIALS):
            h = copy_channel(rng, m, k, RESCUED_DIVISOR)
            cases.append(Case(f"ZF {m}x{k} /{RESCUED_DIVISOR} block {trial}", "rescued", ALG_ZF, m, k, h, 0, 0))
        for level in FAINT_LEVELS:
            for trial in range(FAINT_TRIALS):
                h = copy_channel(rng, m, k, FAINT_DIVISOR, level)
                reg = max(1, int(round(2.0**FAINT_LOADING_LOG2 * largest_diagonal(h, m, k))))
                cases.append(Case(f"RZF 2^{FAINT_LOADING_LOG2:g} {m}x{k} /{FAINT_DIVISOR} layer 0 at 1/{level} "
                                  f"block {trial}", "faint", ALG_RZF, m, k, h, 0, reg))
        for group, divisors in (("spread", SPREAD_DIVISORS), ("strong", STRONG_DIVISORS)):
            for divisor in divisors:
                for exponent in SPREAD_LOADING_LOG2:
                    h = copy_channel(rng, m, k, divisor)
                    reg = max(1, int(round(2.0**exponent * largest_diagonal(h, m, k))))
                    cases.append(Case(f"RZF 2^{exponent} {m}x{k} /{divisor}", group, ALG_RZF, m, k, h, 0, reg))
    return cases




def column_measures(model, case, block):
    """Per live layer, in float64 from the model's array accumulators and FP32 G^-1: b_k, the
    significant bits of the largest raw accumulator component, and the squared spread
    S_k^2 / (g_k value_k), with value_k as before any exclusion."""
    acc = model.block_acc(block["hi"], block["lo"], case.h, case.m, case.k, DIR_DL)
    t, z = model.rows(acc, case.m, case.k, block["live"])
    ginv = tri_to_matrix(block["ginv"], case.k)
    hc = complex_h(case.h, case.m, case.k)
    weight = np.sqrt(np.sum(np.abs(hc) ** 2, axis=0) * 2.0 ** -block["s"])
    live = [j for j in range(case.k) if (block["live"] >> j) & 1]
    measures = {}
    for layer in live:
        parts = [acc[half, layer, :min(32, case.m - 32 * half), :].ravel() for half in range(2) if case.m > 32 * half]
        values = np.concatenate(parts).astype(np.int64)
        bits = int(np.max(np.where(values >= 0, values, -values - 1))).bit_length()
        spread = sum(weight[j] * (abs(ginv[j, layer].real) + abs(ginv[j, layer].imag)) for j in live)
        power = float(np.sum(t[layer, :case.m, :].astype(np.float64) ** 2))
        unit = 14 - int(block["e"][layer]) + (block["s"] >> 1)
        value = power * 2.0 ** (2 * (int(z[layer]) - unit))
        rhs = float(ginv[layer, layer].real) * value
        measures[layer] = (bits, spread**2 / rhs if rhs > 0.0 else math.inf)
    return measures


def predicted_weak(bits, ratio):
    """The column tests in float64; None where the ratio lies too near the threshold to call."""
    if bits < BITS_THRESHOLD:
        return True
    if 0.0 < ratio < math.inf and abs(math.log2(ratio) - RATIO_THRESHOLD_LOG2) < RATIO_MARGIN_LOG2:
        return None
    return bool(ratio > 2.0**RATIO_THRESHOLD_LOG2)


class Tally:
    def __init__(self):
        self.errors = []
        self.copies = {"live": 0, "excluded": 0, "over": 0, "dead": 0}
        self.originals = {"live": 0, "excluded": 0, "over": 0, "dead": 0}
        self.by_group = {}
        self.live = {}
        self.by_bits = 0
        self.by_spread = 0
        self.worst_power = 0.0

    def error(self, text):
        self.errors.append(text)
        print(f"  ERROR {text}")

    def live_column(self, group, bits, ratio):
        ratio_seen, bits_seen = self.live.get(group, (0.0, None))
        self.live[group] = (max(ratio_seen, ratio), bits if bits_seen is None else min(bits_seen, bits))


def check_status(case, block, result, tally):
    """Completion code and the flags that the block's record implies."""
    if result.code != 0:
        tally.error(f"{case.label}: completion code {result.code}")
        return
    record = result.records[0]
    implied = {"dead": (FLAG_DEAD, record.dead != 0), "weak": (FLAG_WEAK, record.weak != 0),
               "retried": (FLAG_RETRIED, record.retries != 0)}
    for name, (bit, want) in implied.items():
        if bool(result.flags & bit) != want:
            tally.error(f"{case.label}: job status flag {name} is {int(bool(result.flags & bit))}, the record "
                        f"(dead {record.dead:04x}, weak {record.weak:04x}, retries {record.retries}) implies {int(want)}")


def check_record(case, block, result, tally):
    record = result.records[0]
    got = (record.dead, record.weak, record.retries, record.flags, record.s)
    want = (block["dead"], block["weak"], block["retries"], RECORD_DOWNLINK | int(block["failed"]), block["s"])
    equal = bool((record.value_bits == block["value"]).all())
    if got != want or not equal:
        tally.error(f"{case.label}: record (dead, weak, retries, flags, s) {got}, model {want}, values equal {equal}")
    for layer in range(case.k):
        if ((record.weak | record.dead) >> layer) & 1 and record.value_bits[layer] != 0:
            tally.error(f"{case.label} layer {layer}: excluded with record value {record.values[layer]:.3e}")


def judge_faint(case, block, p, record, measures, tally):
    """Every live column within 0.1 dB of unit power and within the direction bound. A column of
    layer 0 or 1 may instead be excluded, except when a retry rescued the copy, and every decision
    must agree with the column tests evaluated in float64."""
    ref = reference(case, block)
    print(f"{case.label}: s {block['s']}, retries {record.retries}, failed {block['failed']}, "
          f"dead {record.dead:04x}, weak {record.weak:04x}")
    if record.flags & 1:
        tally.error(f"{case.label}: the block failed")
        return
    if case.group == "rescued" and record.retries < 1:
        tally.error(f"{case.label}: the copy passed the first attempt, no retry to rescue it")
    for layer in range(case.k):
        count = tally.copies if layer == 1 else tally.originals if layer == 0 else None
        weak = (record.weak >> layer) & 1
        dead = (record.dead >> layer) & 1
        bits, ratio = measures.get(layer, (0, math.inf))
        text = f"{bits} bits, squared spread 2^{math.log2(ratio):.1f}" if 0.0 < ratio < math.inf else f"{bits} bits"
        predicted = predicted_weak(bits, ratio) if layer in measures else None
        if weak or dead:
            kind = "weak" if weak else "dead"
            print(f"  layer {layer}: excluded ({kind}), {text}, float64 column norm "
                  f"{np.linalg.norm(ref[:, layer]):.3e}")
            if p[:, layer].any():
                tally.error(f"{case.label} layer {layer}: excluded with precoder words")
            if count is None or case.group == "rescued":
                tally.error(f"{case.label} layer {layer}: excluded ({kind}), which this channel must not be")
                continue
            if weak and predicted is False:
                tally.error(f"{case.label} layer {layer}: weak, but {text} pass both column tests")
            if weak and bits < BITS_THRESHOLD:
                tally.by_bits += 1
            elif weak:
                tally.by_spread += 1
            count["dead" if dead else "excluded"] += 1
            continue
        power = float(np.sum(np.abs(p[:, layer]) ** 2))
        error = direction_error(p[:, layer], ref[:, layer])
        if layer in measures:
            tally.live_column(case.group, bits, ratio)
        tally.worst_power = max(tally.worst_power, abs(db(power)) if power > 0.0 else math.inf)
        if layer < 2 or not error <= bound(case.m):
            print(f"  layer {layer}: power {db(power):+.4f} dB, direction {db(error):.1f} dB "
                  f"(bound {db(bound(case.m)):.1f} dB), {text}")
        if predicted:
            tally.error(f"{case.label} layer {layer}: live, but {text} fail a column test")
        if not abs(db(power)) <= POWER_TOLERANCE_DB:
            tally.error(f"{case.label} layer {layer}: column power {db(power):+.3f} dB")
        if error <= bound(case.m):
            if count is not None:
                count["live"] += 1
        else:
            if count is not None:
                count["over"] += 1
            tally.error(f"{case.label} layer {layer}: live in direction {db(error):.1f} dB, bound "
                        f"{db(bound(case.m)):.1f} dB")


def run_faint(model, args, tally):
    cases = faint_cases(args.seed)
    blocks = [model.block(c.h, c.m, c.k, DIR_DL, c.algorithm, c.noise_var, c.reg_term) for c in cases]
    count, runs = run_probes(cases, blocks, args)
    print(f"{count} probe jobs of {len(cases)} blocks equal the reference at the ports")
    for case, block, (block_jobs, block_results) in zip(cases, blocks, runs):
        for result in block_results:
            check_status(case, block, result, tally)
            check_record(case, block, result, tally)
        p = read_precoder(case, block, block_jobs, block_results, tally)
        measures = column_measures(model, case, block) if not block["failed"] else {}
        record = block_results[0].records[0]
        judge_faint(case, block, p, record, measures, tally)
        group = tally.by_group.setdefault(case.group, [0, 0, 0])
        group[0] += 1
        group[1] += int((record.weak >> 1) & 1)
        group[2] += int(case.k > 1 and not ((record.weak | record.dead) >> 1) & 1)

    c, o = tally.copies, tally.originals
    print(f"copy columns (layer 1): {c['live']} live within the bound, {c['excluded']} excluded as weak, "
          f"{c['dead']} dropped as dead, {c['over']} live above the bound")
    print(f"original columns (layer 0): {o['live']} live within the bound, {o['excluded']} excluded as weak, "
          f"{o['dead']} dropped as dead, {o['over']} live above the bound")
    print(f"weak columns: {tally.by_bits} with fewer than {BITS_THRESHOLD} bits, {tally.by_spread} by the "
          f"squared spread alone")
    for name, (total, weak, live) in tally.by_group.items():
        print(f"  {GROUPS[name]}: {total} blocks, copy excluded in {weak}, live in {live}")
        if name in tally.live:
            ratio, bits = tally.live[name]
            print(f"    live columns: largest squared spread 2^{math.log2(ratio):.2f} (threshold "
                  f"2^{RATIO_THRESHOLD_LOG2:g}), fewest bits {bits} (threshold {BITS_THRESHOLD})")
    print(f"worst |column power| of a live column {tally.worst_power:.4f} dB")
    rescued = tally.by_group.get("rescued", [0, 0, 0])
    if rescued[2] != rescued[0]:
        tally.error(f"{rescued[0] - rescued[2]} rescued copies did not stay live")
    if not tally.by_bits or not tally.by_spread:
        tally.error("cover: no column was excluded by one of the two column tests")


# Ordinary blocks at a loaded condition number of 10^3 to 10^5



def loading_for(eigen, target):
    low, high = 0.0, float(eigen[-1])
    for _ in range(200):
        middle = 0.5 * (low + high)
        if (eigen[-1] + middle) / (eigen[0] + middle) > target:
            low = middle
        else:
            high = middle
    return int(round(high))


def ordinary_channel(rng, m, k, algorithm, target, peak):
    """int16 H of the given peak amplitude and its loading, with a loaded Gram condition number near
    the target. MMSE and RZF load a Gram of twice the target, ZF has the target in the Gram itself."""
    spread = target if algorithm == ALG_ZF else 2.0 * target
    sv = np.sqrt(np.logspace(0.0, -math.log10(spread), k)) if k > 1 else np.ones(1)
    hc = unitary(rng, m, k) @ np.diag(sv) @ unitary(rng, k, k).conj().T
    hc *= peak / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, 0] = np.round(hc.real)
    h[:m, :k, 1] = np.round(hc.imag)
    hq = complex_h(h, m, k)
    eigen = np.linalg.eigvalsh(hq.conj().T @ hq)
    loading = 0 if algorithm == ALG_ZF else loading_for(eigen, target)
    return h, loading, (eigen[-1] + loading) / (eigen[0] + loading)


def ordinary_target(rng, index):
    """Both ends of the range first, then log-uniform between them."""
    if index < len(TARGET_ENDS):
        return TARGET_ENDS[index]
    return 10.0 ** rng.uniform(math.log10(TARGET_ENDS[0]), math.log10(TARGET_ENDS[1]))


def run_ordinary(model, args, tally):
    """One single-block job per channel, so that every block has its own loading."""
    rng = np.random.default_rng(args.seed)
    jobs, cases = [], []
    for algorithm in ORDINARY_ALGORITHMS:
        for m, k in ORDINARY_SHAPES:
            for peak in ORDINARY_PEAKS:
                for index in range(args.blocks):
                    target = ordinary_target(rng, index)
                    h, loading, cond = ordinary_channel(rng, m, k, algorithm, target, peak)
                    noise_var = loading if algorithm == ALG_MMSE else 0
                    reg_term = loading if algorithm == ALG_RZF else 0
                    case = Case(f"{NAMES[algorithm]} {m}x{k} peak {peak} condition {cond:.3g} block {index}",
                                "ordinary", algorithm, m, k, h, noise_var, reg_term)
                    symbols = rng.choice([-SYMBOL_LEVEL, SYMBOL_LEVEL], size=(k, 2))
                    res = np.zeros((1, 1, 16), dtype=np.uint32)
                    res[0, 0, :k] = lanes_of(symbols[:, 0], symbols[:, 1])
                    jobs.append(TopJob(JOB_DL, algorithm, m, k, 1, 1, 1, 1, noise_var, reg_term, 0, h[None].copy(),
                                       res, case.label))
                    cases.append((case, cond))
    print(f"{len(cases)} ordinary downlink blocks ({NAMES[ALG_MMSE]}, {NAMES[ALG_RZF]}, {NAMES[ALG_ZF]}), "
          f"loaded condition numbers {min(c for _, c in cases):.3g} to {max(c for _, c in cases):.3g}, peak "
          f"amplitudes {', '.join(str(p) for p in ORDINARY_PEAKS)}")

    results = run_testbench(args.harness, args.runner, args.seed, jobs, test_folder(args.name))
    print(f"{len(jobs)} jobs equal the reference at the ports")
    excluded = retried = columns = 0
    worst_direction = 0.0
    largest = fewest = None
    for job, result, (case, _) in zip(jobs, results, cases):
        record = result.records[0]
        block = model.block(case.h, case.m, case.k, DIR_DL, case.algorithm, case.noise_var, case.reg_term)
        retried += int(record.retries != 0)
        if result.code != 0:
            tally.error(f"{case.label}: completion code {result.code}")
        check_status(case, block, result, tally)
        check_record(case, block, result, tally)
        if record.weak or record.dead or record.flags & 1:
            excluded += bin(record.weak | record.dead).count("1")
            tally.error(f"{case.label}: record dead {record.dead:04x}, weak {record.weak:04x}, flags "
                        f"{record.flags:02x}")
        if block["failed"]:
            continue
        p = weights_dl(block["words"], block["shift"], block["base_exp"], case.m, case.k)
        ref = reference(case, block)
        for layer, (bits, ratio) in column_measures(model, case, block).items():
            columns += 1
            if largest is None or ratio > largest[0]:
                largest = (ratio, f"{case.label} layer {layer}")
            if fewest is None or bits < fewest[0]:
                fewest = (bits, f"{case.label} layer {layer}")
            if predicted_weak(bits, ratio) is not False:
                tally.error(f"{case.label} layer {layer}: {bits} bits, squared spread 2^{math.log2(ratio):.2f} "
                            f"are at or past a column test threshold")
            worst_direction = max(worst_direction, direction_error(p[:, layer], ref[:, layer]) / bound(case.m))
    print(f"{columns} live columns, {excluded} excluded, {retried} blocks retried")
    if largest is not None:
        print(f"largest squared spread 2^{math.log2(largest[0]):.2f} against the threshold "
              f"2^{RATIO_THRESHOLD_LOG2:g} ({largest[1]})")
        print(f"fewest bits of a built column {fewest[0]} against the threshold {BITS_THRESHOLD} ({fewest[1]})")
        print(f"worst direction error of a stored column {db(worst_direction):+.1f} dB against the bound "
              f"M 2^-{BOUND_SHIFT}")
    if columns == 0:
        tally.error("no live column was measured")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("faint", "ordinary"))
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--harness", required=True)
    parser.add_argument("--runner", required=True, help="harness test that runs a job file")
    parser.add_argument("--blocks", type=int, default=8, help="ordinary blocks per algorithm, shape and peak")
    args = parser.parse_args()

    tally = Tally()
    try:
        model = Model(args.lib)
        if args.mode == "faint":
            run_faint(model, args, tally)
        else:
            run_ordinary(model, args, tally)
    except (RuntimeError, FileNotFoundError, ValueError) as error:
        print(f"FAIL: {error}")
        return 1
    return finish(tally, args.name, shown=40)


if __name__ == "__main__":
    sys.exit(main())
