#!/usr/bin/env python3
"""Direction of downlink precoder columns on dependent layers, on the model or on lm_top, and the
downlink column tests on ordinary blocks."""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np

from model_lib import (ALG_MMSE, ALG_RZF, ALG_ZF, DIR_DL, Model, bits_to_f64, finish, tri_index, tri_to_matrix,
                       weights_dl)
from top_jobs import DIR_DL as JOB_DL, TopJob, lane_values, lanes_of, run_testbench, test_folder

SHAPES = ((64, 16), (32, 8), (16, 4), (8, 2))
ALGORITHMS = ((ALG_ZF, "ZF"), (ALG_RZF, "RZF"))
# Layer 1 is layer 0 over the divisor plus integer noise up to the given size. Divisor 16 is
# rescued by one retry, divisor 4 by two (Numerics, section Decomposition).
CHANNELS = (("exact /16", 16, 0), ("exact /4", 4, 0), ("near /16", 16, 1), ("near /4", 4, 4))
# Faint exact copies, with layer 0 on a grid of the divisor. Their pivots lie far below the
# first-attempt threshold unless an RZF regularization holds them up.
FAINT_CHANNELS = (("exact /64", 64, 0), ("exact /256", 256, 0), ("exact /1024", 1024, 0))
TRIALS = 2
# RZF regularization relative to the largest Gram diagonal, far below the pivot threshold, so
# that RZF retries like ZF
RZF_LOADING = 2.0**-32
RETRY_LOADING = (0.0, 2.0**-15, 2.0**-12)
POWER_TOLERANCE_DB = 0.1
# Direction bound of a live column, 1 - |cos| <= M 2^(1 - 2 BITS) (Numerics, section Filter rows)
BITS = 7
BOUND_SHIFT = 2 * BITS - 1
BIN_DB = 10
FLOOR_DB = -120.0
# Downlink column tests (Numerics, section Downlink column tests): fewest bits of the built column
# and the largest squared spread
COL_BITS = 7
SPREAD_MAX_LOG2 = 36
# Ordinary blocks: shapes, loaded condition numbers 10^3 to 10^5 and peak amplitudes of H
ORDINARY_SHAPES = ((64, 16), (64, 8), (32, 8), (32, 16), (16, 4), (16, 16), (8, 2), (8, 8))
ORDINARY_ALGORITHMS = ((ALG_MMSE, "MMSE"), (ALG_RZF, "RZF"), (ALG_ZF, "ZF"))
ORDINARY_PEAKS = (32000, 4000, 1000)


@dataclass
class Case:
    label: str
    algorithm: int
    m: int
    k: int
    h: np.ndarray  # (64, 16, 2) int16
    reg_term: int
    noise_var: int = 0


def complex_h(h, m, k):
    return h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)


def make_cases(seed, channels, algorithms=ALGORITHMS, rzf_loading=RZF_LOADING):
    rng = np.random.default_rng(seed)
    cases = []
    for m, k in SHAPES:
        for algorithm, name in algorithms:
            for channel, divisor, noise in channels:
                grid = max(16, divisor)
                for trial in range(TRIALS):
                    h = np.zeros((64, 16, 2), dtype=np.int16)
                    h[:m, :k, :] = rng.integers(-20000, 20001, size=(m, k, 2))
                    base = rng.integers(-(32767 // grid), 32767 // grid + 1, size=(m, 2)) * grid
                    h[:m, 0, :] = base
                    h[:m, 1, :] = base // divisor + rng.integers(-noise, noise + 1, size=(m, 2))
                    reg_term = 0
                    if algorithm == ALG_RZF:
                        largest = float(np.max(np.sum(np.abs(complex_h(h, m, k)) ** 2, axis=0)))
                        reg_term = max(1, int(round(rzf_loading * largest)))
                    cases.append(Case(f"{name} {m}x{k} {channel} block {trial}", algorithm, m, k, h, reg_term))
    return cases


def bound(m):
    return m * 2.0**-BOUND_SHIFT


def db(x):
    return 10.0 * math.log10(x) if x > 0.0 else -math.inf


def direction_error(p, ref):
    """1 - |<p, ref>| / (|p| |ref|), floored at 2^-60 to stay printable."""
    scale = np.linalg.norm(p) * np.linalg.norm(ref)
    if scale == 0.0:
        return 1.0
    return max(1.0 - abs(np.vdot(ref, p)) / scale, 2.0**-60)


def reference(case, block):
    """Columns of the float64 precoder H (G + lambda I)^-1 of the integer Gram with the loading of the
    attempt that succeeded, L0 plus delta_r 2^s on every layer whose H column is not zero."""
    hc = complex_h(case.h, case.m, case.k)
    gram = hc.conj().T @ hc
    present = [j for j in range(case.k) if gram[j, j].real > 0.0]
    own = case.noise_var if case.algorithm == ALG_MMSE else case.reg_term
    loading = own + RETRY_LOADING[min(block["retries"], 2)] * 2.0 ** block["s"]
    ref = np.zeros((case.m, case.k), dtype=complex)
    if present:
        sub = gram[np.ix_(present, present)] + loading * np.eye(len(present))
        ref[:, present] = hc[:, present] @ np.linalg.inv(sub)
    return ref


def operand_precoder(case, block):
    """H C in float64 from the block-floating-point operands of C, before the array and the drain."""
    hi = block["hi"].astype(np.int64)
    lo = block["lo"].astype(np.int64)
    v = (hi * 2**15 + lo).astype(np.float64)
    c = np.zeros((case.k, case.k), dtype=complex)
    for layer in range(case.k):
        scale = 2.0 ** (int(block["e"][layer]) - 29)
        c[:, layer] = (v[layer, :case.k, 0] + 1j * v[layer, :case.k, 1]) * scale
    return complex_h(case.h, case.m, case.k) @ c


@dataclass
class Column:
    m: int
    layer: int
    error: float
    retries: int
    exact: bool
    bits: int = None
    inverse_error: float = None
    operand_error: float = None
    spread: float = None  # log2 of the squared spread of the column tests

    @property
    def pair(self):
        return self.layer < 2


class Tally:
    def __init__(self, exclusions=False, verbose=True):
        self.verbose = verbose
        self.errors = []
        self.columns = []
        self.blocks = {}
        self.dropped = 0
        self.dropped_layers = []
        self.worst_power = 0.0
        # Columns excluded by the downlink column tests (weak) or for a zero measured power (dead),
        # as (label, layer, kind); allowed only where the channels ask for it
        self.exclusions = exclusions
        self.excluded = []

    def error(self, text):
        self.errors.append(text)
        print(f"  ERROR {text}")


def check_block(case, block, p, tally, stages=None):
    """Column power and direction of every live column of the precoder p (m x k, true units)."""
    retries, failed = block["retries"], block["failed"]
    key = (case.m, case.k, case.algorithm)
    tally.blocks.setdefault(key, set()).add(-1 if failed else retries)
    if tally.verbose:
        print(f"{case.label}: s {block['s']}, retries {retries}, failed {failed}, dead {block['dead']:04x}, "
              f"weak {block['weak']:04x}")
    if failed:
        if p.any():
            tally.error(f"{case.label}: failed block with precoder words")
        return
    ref = reference(case, block)
    limit = bound(case.m)
    for layer in range(case.k):
        weak = (block["weak"] >> layer) & 1
        dead = not (block["live"] >> layer) & 1 or (block["dead"] >> layer) & 1
        if weak or dead:
            if p[:, layer].any():
                tally.error(f"{case.label} layer {layer}: excluded layer with precoder words")
            if block["value"][layer]:
                tally.error(f"{case.label} layer {layer}: excluded layer with a record value")
            if weak and dead:
                tally.error(f"{case.label} layer {layer}: both weak and dead")
            kind = "weak" if weak else "dead"
            if np.linalg.norm(ref[:, layer]) > 0.0:
                text = f"  layer {layer}: excluded as {kind}, float64 column norm {np.linalg.norm(ref[:, layer]):.3e}"
                if stages is not None and layer in stages:
                    bits, inverse, spread = stages[layer][0], stages[layer][1], stages[layer][4]
                    text += (f", built column {bits} bits, squared spread 2^{spread:.1f}, FP32 H G^-1 "
                             f"{db(inverse):.1f} dB against {db(limit):.1f} dB")
                    if weak and bits >= COL_BITS:
                        kind = "weak by the spread alone"
                print(text)
                if tally.exclusions:
                    tally.excluded.append((case.label, layer, kind))
                elif weak:
                    tally.error(f"{case.label} layer {layer}: excluded as weak")
                else:
                    tally.dropped += 1
                    tally.dropped_layers.append(f"{case.label} layer {layer}")
            continue
        power = float(np.sum(np.abs(p[:, layer]) ** 2))
        tally.worst_power = max(tally.worst_power, abs(db(power)) if power > 0.0 else math.inf)
        column = Column(case.m, layer, direction_error(p[:, layer], ref[:, layer]), retries, "exact" in case.label)
        text = f"  layer {layer}: power {db(power):+.4f} dB, direction {db(column.error):.1f} dB"
        if stages is not None:
            column.bits, column.inverse_error, column.operand_error, rounding_error, column.spread = stages[layer]
            text += (f" (H G^-1 {db(column.inverse_error):.1f} dB, H C {db(column.operand_error):.1f} dB, "
                     f"t against H C {db(rounding_error):.1f} dB, built column {column.bits} bits, "
                     f"squared spread 2^{column.spread:.1f})")
        tally.columns.append(column)
        if (tally.verbose and layer < 2) or not column.error <= limit or not abs(db(power)) <= POWER_TOLERANCE_DB:
            print(text)
        if not abs(db(power)) <= POWER_TOLERANCE_DB:
            tally.error(f"{case.label} layer {layer}: column power {db(power):+.3f} dB")
        if not column.error <= limit:
            tally.error(f"{case.label} layer {layer}: direction error {db(column.error):.1f} dB, "
                        f"bound {db(limit):.1f} dB")


def squared_spread(model, case, block):
    """log2 of S_k^2 / (g_k value_k) per live layer, from the model's S_k, in float64."""
    spread = bits_to_f64(model.spread(block["ginv"], case.h, case.m, case.k, block["s"], block["live"]))
    ginv = bits_to_f64(block["ginv"])
    t, z = model_rows(model, case, block)
    out = {}
    for layer in range(case.k):
        if not (block["live"] >> layer) & 1:
            continue
        g = ginv[tri_index(layer, layer), 0]
        # value_k as before an exclusion, from the rows
        power = float(np.sum(t[layer, :case.m, :].astype(np.float64) ** 2))
        unit = 14 - int(block["e"][layer]) + (block["s"] >> 1)
        value = power * 2.0 ** (2 * (int(z[layer]) - unit))
        rhs = g * value
        out[layer] = math.log2(spread[layer] ** 2 / rhs) if rhs > 0.0 and spread[layer] > 0.0 else math.inf
    return out


def model_rows(model, case, block):
    """Rows t and shifts Z_k of a block, kept in the block with its raw accumulators."""
    if "rows" not in block:
        acc = model.block_acc(block["hi"], block["lo"], case.h, case.m, case.k, DIR_DL)
        block["acc"] = acc
        block["rows"] = model.rows(acc, case.m, case.k, block["live"])
    return block["rows"]


def model_stages(model, case, block):
    """Per live layer: bits kept by t, direction errors of H G^-1 and H C against float64, of t
    against H C, and the squared spread of the column tests."""
    t, _ = model_rows(model, case, block)
    acc = block["acc"]
    bits = model.column_bits(acc, case.m, case.k, block["live"])
    spread = squared_spread(model, case, block)
    rows = t[:case.k, :case.m, 0].astype(np.float64) + 1j * t[:case.k, :case.m, 1].astype(np.float64)
    inverse = complex_h(case.h, case.m, case.k) @ tri_to_matrix(block["ginv"], case.k)
    operand = operand_precoder(case, block)
    ref = reference(case, block)
    stages = {}
    for layer in range(case.k):
        if not (block["live"] >> layer) & 1:
            continue
        stages[layer] = (int(bits[layer]), direction_error(inverse[:, layer], ref[:, layer]),
                         direction_error(operand[:, layer], ref[:, layer]),
                         direction_error(rows[layer], operand[:, layer]), spread[layer])
    return stages


def summary(tally, grouped=True):
    """Direction errors as percentiles and a histogram per group of columns."""
    print(f"direction error 1 - |cos| of {len(tally.columns)} live columns against float64, in dB")
    attempts = {0: "no retry", 1: "1 retry", 2: "2 retries"}
    groups = [(f"layers 0 and 1, {kind} copy, {attempts[count]}",
               lambda c, e=(kind == "exact"), r=count: c.pair and c.exact == e and c.retries == r)
              for kind in ("exact", "near") for count in (0, 1, 2)]
    groups.append(("other layers", lambda c: not c.pair))
    if not grouped:
        groups = [("all columns", lambda c: True)]
    edges = np.arange(FLOOR_DB, BIN_DB / 2, BIN_DB)
    for title, pick in groups:
        chosen = [c for c in tally.columns if pick(c)]
        if not chosen:
            continue
        values = np.array([db(c.error) for c in chosen])
        low, median, high, top = np.percentile(values, [0, 50, 90, 100])
        print(f"  {title}: {len(values)} columns, min {low:.1f}, median {median:.1f}, 90th percentile "
              f"{high:.1f}, max {top:.1f}")
        counts, _ = np.histogram(np.clip(values, FLOOR_DB, -1e-9), bins=edges)
        print("    " + ", ".join(f"[{edges[i]:.0f}, {edges[i + 1]:.0f}) {counts[i]}"
                                  for i in range(len(counts)) if counts[i]))
        bits = [c.bits for c in chosen if c.bits is not None]
        if bits:
            print(f"    built column {min(bits)} to {max(bits)} bits, median {int(np.median(bits))}")
        spreads = [c.spread for c in chosen if c.spread is not None]
        if spreads:
            print(f"    squared spread 2^{min(spreads):.1f} to 2^{max(spreads):.1f}")
    over = [c for c in tally.columns if not c.error <= bound(c.m)]
    print(f"  {len(over)} column{'' if len(over) == 1 else 's'} above the bound M 2^-{BOUND_SHIFT} ({db(bound(64)):.1f} dB at M = 64, "
          f"{db(bound(8)):.1f} dB at M = 8), {tally.dropped} layers dropped as dead, worst |column power| "
          f"{tally.worst_power:.4f} dB")
    if tally.exclusions:
        for title, pick in (("copy columns (layer 1)", lambda layer: layer == 1),
                            ("other columns", lambda layer: layer != 1)):
            within = sum(pick(c.layer) and c.error <= bound(c.m) for c in tally.columns)
            above = sum(pick(c.layer) and not c.error <= bound(c.m) for c in tally.columns)
            kinds = [kind for _, layer, kind in tally.excluded if pick(layer)]
            weak = sum(kind.startswith("weak") for kind in kinds)
            alone = kinds.count("weak by the spread alone")
            dead = kinds.count("dead")
            print(f"  {title}: {within} within the bound, {above} above it, {weak} excluded as weak "
                  f"({weak - alone} with fewer than {COL_BITS} bits, {alone} by the squared spread alone), "
                  f"{dead} excluded as dead")
    staged = [c for c in over if c.operand_error is not None]
    if staged:
        inverse = sum(not c.inverse_error <= bound(c.m) for c in staged)
        operand = sum(not c.operand_error <= bound(c.m) for c in staged)
        print(f"  of those, {inverse} are above it already in H G^-1 (decomposition), {operand} in H C from the "
              f"array operands (downlink scaling and block floating point) and {len(staged) - operand} only "
              f"after the rounding of t")


def cover(tally):
    for (m, k, algorithm), seen in sorted(tally.blocks.items()):
        name = dict(ALGORITHMS)[algorithm]
        if not {1, 2} <= seen:
            tally.error(f"cover: {name} {m}x{k} gave no block with one or no block with two retries")


def run_model(model, cases, tally):
    for case in cases:
        block = model.block(case.h, case.m, case.k, DIR_DL, case.algorithm, 0, case.reg_term)
        p = weights_dl(block["words"], block["shift"], block["base_exp"], case.m, case.k)
        stages = None if block["failed"] else model_stages(model, case, block)
        check_block(case, block, p, tally, stages)


# On lm_top a symbol of 1 on layer j gives y = w_a[j] at antenna a, which comes out unchanged at an
# output shift equal to the antenna's exponent F. One job per exponent in the block reads every
# precoder word exactly.

def antenna_exponents(block, m):
    return [int(block["base_exp"][0]) - int(block["shift"][a]) for a in range(m)]


def probe_jobs(case, block):
    res = np.zeros((case.k, 16), dtype=np.uint32)
    for layer in range(case.k):
        res[layer, layer] = lanes_of(1, 0)
    shifts = sorted(set(antenna_exponents(block, case.m)))
    return [TopJob(JOB_DL, case.algorithm, case.m, case.k, case.k, case.k, 1, 1, case.noise_var, case.reg_term, shift,
                   case.h[None].copy(), res.reshape(1, case.k, 16).copy(), case.label) for shift in shifts]


def run_probes(cases, blocks, args):
    """Runs the probe jobs of every block in one testbench run, and returns their count and each
    block's jobs and results."""
    plan, jobs = [], []
    for case, block in zip(cases, blocks):
        made = probe_jobs(case, block)
        plan.append((len(jobs), len(made)))
        jobs.extend(made)
    results = run_testbench(args.harness, args.runner, args.seed, jobs, test_folder(args.name))
    return len(jobs), [(jobs[first:first + count], results[first:first + count]) for first, count in plan]


def read_precoder(case, block, jobs, results, tally):
    """Words read at the ports against the model's, then P in true units."""
    by_shift = {job.out_shift: result for job, result in zip(jobs, results)}
    p = np.zeros((case.m, case.k), dtype=complex)
    words = block["words"]
    mismatches = 0
    for a, f in enumerate(antenna_exponents(block, case.m)):
        read = lane_values(by_shift[f].outputs[:case.k, a])
        expected = np.array([complex(int(words[a // 2, 16 * (a % 2) + j, 0]), int(words[a // 2, 16 * (a % 2) + j, 1]))
                             for j in range(case.k)])
        mismatches += int(np.sum(read != expected))
        p[a, :] = read * 2.0**-f
    if mismatches:
        tally.error(f"{case.label}: {mismatches} precoder words read at the ports differ from the model")
    return p


def check_record(case, block, results, tally):
    for result in results:
        record = result.records[0]
        want_flags = 4 | int(block["failed"])
        got = (record.dead, record.weak, record.retries, record.flags, record.s)
        want = (block["dead"], block["weak"], block["retries"], want_flags, block["s"])
        if result.code != 0 or got != want or (record.value_bits != block["value"]).any():
            tally.error(f"{case.label}: completion code {result.code}, record (dead, weak, retries, flags, s) "
                        f"{got}, model {want}, values equal {bool((record.value_bits == block['value']).all())}")
            return


def run_top(model, cases, args, tally):
    blocks = [model.block(case.h, case.m, case.k, DIR_DL, case.algorithm, 0, case.reg_term) for case in cases]
    count, runs = run_probes(cases, blocks, args)
    print(f"bit for bit against the reference: {count} jobs passed")
    for case, block, (block_jobs, block_results) in zip(cases, blocks, runs):
        check_record(case, block, block_results, tally)
        check_block(case, block, read_precoder(case, block, block_jobs, block_results, tally), tally)


# Ordinary blocks: no column may be excluded by the column tests

def unitary(rng, rows, cols):
    q, r = np.linalg.qr(rng.normal(size=(rows, cols)) + 1j * rng.normal(size=(rows, cols)))
    return q * (np.diag(r) / np.abs(np.diag(r)))


def ordinary_case(rng, index):
    """A channel of given peak amplitude whose loaded Gram has a condition number drawn
    log-uniformly from 10^3 to 10^5, with the loading as the noise variance (MMSE) or the
    regularization (RZF), or none (ZF)."""
    m, k = ORDINARY_SHAPES[index % len(ORDINARY_SHAPES)]
    algorithm, name = ORDINARY_ALGORITHMS[(index // len(ORDINARY_SHAPES)) % len(ORDINARY_ALGORITHMS)]
    peak = ORDINARY_PEAKS[(index // (len(ORDINARY_SHAPES) * len(ORDINARY_ALGORITHMS))) % len(ORDINARY_PEAKS)]
    target = 10.0 ** rng.uniform(3.0, 5.0)
    # A loaded channel starts from twice the target and is brought back by its loading
    span = target if algorithm == ALG_ZF else 2.0 * target
    sv = np.sqrt(np.logspace(0.0, -math.log10(span), k))
    hc = unitary(rng, m, k) @ np.diag(sv) @ unitary(rng, k, k).conj().T
    hc *= peak / np.max(np.abs(np.concatenate([hc.real, hc.imag])))
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, 0] = np.round(hc.real)
    h[:m, :k, 1] = np.round(hc.imag)
    eigen = np.linalg.eigvalsh(complex_h(h, m, k).conj().T @ complex_h(h, m, k))
    loading = 0
    if algorithm != ALG_ZF:
        low, high = 0.0, float(eigen[-1])
        for _ in range(200):
            middle = 0.5 * (low + high)
            if (eigen[-1] + middle) / (eigen[0] + middle) > target:
                low = middle
            else:
                high = middle
        loading = int(round(high))
    cond = (eigen[-1] + loading) / (eigen[0] + loading)
    label = f"{name} {m}x{k} peak {peak} condition {cond:.3g} block {index}"
    case = Case(label, algorithm, m, k, h, loading if algorithm == ALG_RZF else 0,
                loading if algorithm == ALG_MMSE else 0)
    return case, cond


def run_ordinary(args):
    tally = Tally(verbose=False)
    rng = np.random.default_rng(args.seed)
    model = Model(args.lib)
    fewest, largest = None, None
    conds = []
    retried = 0
    for index in range(args.ordinary):
        case, cond = ordinary_case(rng, index)
        conds.append(cond)
        block = model.block(case.h, case.m, case.k, DIR_DL, case.algorithm, case.noise_var, case.reg_term)
        retried += int(block["retries"] != 0)
        if block["failed"]:
            tally.error(f"{case.label}: failed block")
            continue
        stages = model_stages(model, case, block)
        for layer, stage in stages.items():
            bits, spread = stage[0], stage[4]
            if fewest is None or bits < fewest[0]:
                fewest = (bits, f"{case.label} layer {layer}")
            if largest is None or spread > largest[0]:
                largest = (spread, f"{case.label} layer {layer}")
        p = weights_dl(block["words"], block["shift"], block["base_exp"], case.m, case.k)
        check_block(case, block, p, tally, stages)

    print(f"{args.ordinary} ordinary downlink blocks ({', '.join(n for _, n in ORDINARY_ALGORITHMS)}), "
          f"loaded condition numbers {min(conds):.3g} to {max(conds):.3g}, peak amplitudes "
          f"{', '.join(str(p) for p in ORDINARY_PEAKS)}, {retried} retried")
    print(f"  {len(tally.columns)} live columns, none may be excluded")
    if fewest is not None:
        print(f"  fewest bits of a built column {fewest[0]} against the threshold {COL_BITS} ({fewest[1]})")
        print(f"  largest squared spread 2^{largest[0]:.1f} against the threshold 2^{SPREAD_MAX_LOG2} ({largest[1]})")
    summary(tally, grouped=False)
    return finish(tally, args.name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("target", choices=("model", "top"))
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--harness")
    parser.add_argument("--runner", default="top_num_dl", help="harness test that runs a job file")
    parser.add_argument("--only", help="run only the cases whose label contains this text")
    parser.add_argument("--faint", action="store_true", help="faint exact copies instead of the retried channels")
    parser.add_argument("--rzf-loading", type=float, nargs="+", metavar="EXP",
                        help="RZF only, at each regularization 2^EXP of the largest diagonal")
    parser.add_argument("--divisors", type=int, nargs="+", metavar="C",
                        help="exact copies over these divisors in place of the faint channels")
    parser.add_argument("--ordinary", type=int, metavar="BLOCKS",
                        help="the column tests on this many ordinary blocks, model only")
    args = parser.parse_args()

    if args.ordinary:
        return run_ordinary(args)

    # Faint copies may be excluded by the downlink column tests; the retried channels may not
    tally = Tally(exclusions=args.faint)
    channels = FAINT_CHANNELS if args.faint else CHANNELS
    if args.divisors:
        channels = tuple((f"exact /{divisor}", divisor, 0) for divisor in args.divisors)
    if args.rzf_loading:
        cases = []
        for exponent in args.rzf_loading:
            cases.extend(make_cases(args.seed, channels, ((ALG_RZF, f"RZF 2^{exponent:g}"),), 2.0**exponent))
    else:
        cases = make_cases(args.seed, channels)
    cases = [case for case in cases if not args.only or args.only in case.label]
    if not cases:
        print(f"FAIL: no case matches {args.only!r}")
        return 1
    try:
        model = Model(args.lib)
        if args.target == "model":
            run_model(model, cases, tally)
        else:
            if not args.harness:
                raise RuntimeError("--harness is required on the top")
            run_top(model, cases, args, tally)
    except (RuntimeError, FileNotFoundError) as error:
        print(f"FAIL: {error}")
        return 1

    summary(tally)
    for layers in tally.dropped_layers:
        tally.error(f"{layers}: dropped as dead with a non-zero column")
    if not args.only and not args.faint and not args.rzf_loading:
        cover(tally)
    if args.divisors and not args.only and not any(kind == "weak by the spread alone" for *_, kind in tally.excluded):
        tally.error("cover: no column was excluded by the squared spread alone")
    return finish(tally, args.name)


if __name__ == "__main__":
    sys.exit(main())
