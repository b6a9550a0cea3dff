#!/usr/bin/env python3
"""Uplink layer gains in the egress of lm_top at their edges, against the model and the numerics recipe."""

import argparse
import math
import os
import sys
from dataclasses import dataclass

import numpy as np

from model_lib import DIR_DL, DIR_UL, Model, egress_recipe, finish, rhu, uplink_gain
from top_jobs import ALG_MMSE, ALG_RZF, ALG_ZF, ALGORITHMS, USER_ZERO_BLOCK, TopJob, lanes_of, run_testbench, \
    test_folder
from top_numeric import random_h

SHAPES = ((8, 4), (40, 6), (64, 16))
# Candidate channels per case, the one with most carried gains is kept
SWEEP = 24
# One block per job of at most 16 x 14 REs
NB = 16
MAX_SYMBOLS = 14
RANDOM_RES = 8
SAMPLE_MAX = 32766
GAIN_CARRY = 1 << 15

USER_START = 1 << 0
FLAG_DEAD = 1 << 0
FLAG_WEAK = 1 << 1
FLAG_RETRIED = 1 << 2
FLAG_PIVOT_FAIL = 1 << 3
FLAG_OUT_SAT = 1 << 10
RECORD_FAILED = 1 << 0
RECORD_DOWNLINK = 1 << 2


@dataclass
class Case:
    name: str
    direction: int
    algorithm: int
    m: int
    k: int
    h: np.ndarray  # (64, 16, 2) int16
    noise_var: int
    reg_term: int
    block: dict = None
    rows: np.ndarray = None  # t(k, a), (16, 64, 2)
    gain: list = None  # g_k by the recipe
    exponent: list = None  # F of layer k by the recipe
    carried: int = 0


def largest_diagonal(h, m, k):
    hc = h[:m, :k, 0].astype(np.float64) + 1j * h[:m, :k, 1].astype(np.float64)
    return float(np.max(np.sum(np.abs(hc) ** 2, axis=0)))


# Weights by the recipe

def significand(bits):
    """m_k and x_k of an FP32 factor, 0 and 0 for a zero."""
    bits = int(bits)
    if bits & 0x7FFFFFFF == 0:
        return 0, 0
    return (bits & 0x7FFFFF) | 0x800000, ((bits >> 23) & 0xFF) - 127


def prepare(model, case, errors):
    """Runs the model's weight path and derives the uplink gains and exponents from its factors."""
    block = model.block(case.h, case.m, case.k, case.direction, case.algorithm, case.noise_var, case.reg_term)
    case.block = block
    if case.direction == DIR_DL:
        if (block["gain"] != 0).any():
            errors.append(f"{case.name}: downlink block with gains {block['gain'].tolist()} in the model")
        return
    acc = model.block_acc(block["hi"], block["lo"], case.h, case.m, case.k, DIR_UL)
    rows, z = model.rows(acc, case.m, case.k, block["live"])
    sums = model.sums(rows, case.h, case.m, case.k, DIR_UL, block["live"])
    factor, value, weak, _ = model.factors(sums, case.k, DIR_UL, case.noise_var, block["live"], z, block["e"],
                                           block["s"])
    case.rows = rows.astype(np.int64)
    case.gain, case.exponent = [], []
    for layer in range(16):
        usable = layer < case.k and (block["live"] >> layer) & 1 and not (weak >> layer) & 1
        mantissa, exponent = significand(factor[layer]) if usable else (0, 0)
        gain, shifted = uplink_gain(mantissa, exponent)
        case.carried += mantissa != 0 and rhu(mantissa, 8) == 1 << 16
        case.gain.append(gain)
        case.exponent.append(15 - shifted)

    # The model's store must hold t, no shift, the gain and 15 - x'
    words = block["words"]
    for layer in range(16):
        for half in range(2):
            want = np.zeros((32, 2), dtype=np.int64)
            if case.gain[layer]:
                want[:] = rows[layer, 32 * half:32 * half + 32]
            if (words[2 * layer + half].astype(np.int64) != want).any() or block["shift"][2 * layer + half] != 0:
                errors.append(f"{case.name}: model store word {2 * layer + half} is not the filter row")
        if int(block["gain"][layer]) != case.gain[layer] or int(block["base_exp"][layer]) != case.exponent[layer]:
            errors.append(f"{case.name} layer {layer}: model gain {block['gain'][layer]} base_exp "
                          f"{block['base_exp'][layer]}, recipe {case.gain[layer]} and {case.exponent[layer]}")
    if (value != block["value"]).any() or weak != block["weak"]:
        errors.append(f"{case.name}: record values or weak mask of the model build differ from its factors")


# Cases

def pick(model, make, count, score, errors):
    """The best scoring of count candidate cases, with the sweep's carried and live layer counts."""
    best, carried, live = None, 0, 0
    for _ in range(count):
        case = make()
        prepare(model, case, errors)
        carried += case.carried
        live += sum(1 for g in case.gain if g)
        if best is None or score(case) > score(best):
            best = case
    return best, carried, live


def cases_for(model, rng, m, k, errors, sweep):
    cases = []
    tally = {}

    def light(algorithm):
        def make():
            h = random_h(rng, m, k)
            noise = max(1, round(1e-8 * largest_diagonal(h, m, k)))
            reg = 2 * noise if algorithm == ALG_RZF else 0
            return Case(f"UL {m}x{k} {ALGORITHMS[algorithm]} light loading", DIR_UL, algorithm, m, k, h, noise, reg)
        return make

    # Carried gains first, then a gain just below 2^16 that did not carry
    def light_score(case):
        return case.carried + 4 * any(g >= (1 << 16) - 256 for g in case.gain)

    for algorithm in (ALG_ZF, ALG_MMSE, ALG_RZF):
        case, carried, live = pick(model, light(algorithm), sweep, light_score, errors)
        tally[ALGORITHMS[algorithm]] = (carried, live)
        cases.append(case)

    h = random_h(rng, m, k)
    noise = min(2**32 - 1, round(0.05 * largest_diagonal(h, m, k)))
    case = Case(f"UL {m}x{k} MMSE heavy loading", DIR_UL, ALG_MMSE, m, k, h, noise, 0)
    prepare(model, case, errors)
    cases.append(case)

    # Layer 1 a faint copy of layer 0 and layer 2 all zero. A ZF copy over 16 now retries and stays
    # measurable, so every other candidate is an exact MMSE copy over 2048 under a loading of about
    # 2^-20 of the largest diagonal, which passes the first attempt and leaves the copy weak.
    candidate = [0]

    def excluded():
        candidate[0] += 1
        faint = candidate[0] % 2 == 0
        divisor = 2048 if faint else 16
        h = random_h(rng, m, k)
        base = rng.integers(-(32767 // divisor), 32767 // divisor + 1, size=(m, 2)) * divisor
        h[:m, 0, :] = base
        h[:m, 1, :] = base // divisor
        h[:m, 2, :] = 0
        if faint:
            noise = max(1, round(2.0**-20 * largest_diagonal(h, m, k)))
            return Case(f"UL {m}x{k} MMSE faint copy and zero layer", DIR_UL, ALG_MMSE, m, k, h, noise, 0)
        noise = max(1, round(1e-5 * largest_diagonal(h, m, k)))
        return Case(f"UL {m}x{k} ZF faint copy and zero layer", DIR_UL, ALG_ZF, m, k, h, noise, 0)

    def excluded_score(case):
        block = case.block
        return (not block["failed"]) * 2 + (block["weak"] != 0)

    case, _, _ = pick(model, excluded, 8, excluded_score, errors)
    cases.append(case)
    return cases, tally


# Stream REs

def extended_gcd(a, b):
    if b == 0:
        return (abs(a), 1 if a >= 0 else -1, 0)
    g, x, y = extended_gcd(b, a % b)
    return g, y, x - (a // b) * y


def solve(a, b, target):
    """Integers p, q in int16 range with a p + b q = target, or None."""
    if a == 0 and b == 0:
        return (0, 0) if target == 0 else None
    g, s, t = extended_gcd(a, b)
    if target % g:
        return None
    p0, q0 = s * (target // g), t * (target // g)
    step_p, step_q = b // g, -(a // g)
    centres = []
    if step_p:
        centres.append(-p0 / step_p)
    if step_q:
        centres.append(-q0 / step_q)
    best = None
    for centre in centres:
        base = math.floor(centre)
        for n in range(base - 2, base + 3):
            p, q = p0 + n * step_p, q0 + n * step_q
            if best is None or max(abs(p), abs(q)) < max(abs(best[0]), abs(best[1])):
                best = (p, q)
    if best is None or max(abs(best[0]), abs(best[1])) > SAMPLE_MAX:
        return None
    return best


def targets(gain, d):
    """Filter sums that put the egress of a gain at its edges for d."""
    if d <= 0:
        return [0, 1, -1, 2]
    if d >= 63:
        return [1, -1, 3, -3]
    found = []
    twos = (gain & -gain).bit_length() - 1
    if twos < d:
        odd = gain >> twos
        modulus = 1 << (d - twos)
        residue = ((1 << (d - 1 - twos)) * pow(odd, -1, modulus)) % modulus
        found += [residue, residue - modulus]
    step = 1 << d
    high = (32768 * step - (step >> 1) - 1) // gain
    low = -((32768 * step + (step >> 1)) // gain)
    found += [high, high + 1, low, low - 1]
    return found


def pivots(rows, layer, m):
    """Antennas of the layer whose filter entry has coprime components, largest first."""
    found = []
    for ant in range(m):
        re, im = int(rows[layer, ant, 0]), int(rows[layer, ant, 1])
        if math.gcd(re, im) == 1:
            found.append((abs(re) + abs(im), ant))
    return [ant for _, ant in sorted(found, reverse=True)]


def crafted_res(case, out_shift, budget):
    """Single-antenna REs whose filter sum of one layer component hits an edge of the egress."""
    lists = []
    for layer in range(case.k):
        gain = case.gain[layer]
        if not gain:
            continue
        d = case.exponent[layer] - out_shift
        antennas = pivots(case.rows, layer, case.m)[:4]
        items = []
        for index, target in enumerate(targets(gain, d)):
            for part in (0, 1):
                turn = index % len(antennas) if antennas else 0
                for ant in antennas[turn:] + antennas[:turn]:
                    re, im = int(case.rows[layer, ant, 0]), int(case.rows[layer, ant, 1])
                    # Real part re p - im q, imaginary part im p + re q for the sample p + jq
                    found = solve(re, -im, target) if part == 0 else solve(im, re, target)
                    if found is not None:
                        items.append((ant, found))
                        break
        lists.append(items)
    res = []
    while len(res) < budget and any(lists):
        for items in lists:
            if items and len(res) < budget:
                res.append(items.pop(0))
    return res


def uplink_res(rng, case, out_shift):
    m, k = case.m, case.k
    lanes = 32 * -(-m // 32)
    columns = [(None, j) for j in range(k)]
    fixed = RANDOM_RES + len(columns)
    crafted = crafted_res(case, out_shift, NB * MAX_SYMBOLS - fixed)
    symbols = -(-(fixed + len(crafted)) // NB)
    res = np.zeros((symbols * NB, lanes), dtype=np.uint32)
    res[:, m:] = lanes_of(rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=(symbols * NB, lanes - m)),
                          rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=(symbols * NB, lanes - m)))
    row = 0
    for _ in range(RANDOM_RES):
        res[row, :m] = lanes_of(rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=m),
                                rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=m))
        row += 1
    for _, j in columns:
        res[row, :m] = lanes_of(case.h[:m, j, 0], case.h[:m, j, 1])
        row += 1
    for ant, (p, q) in crafted:
        res[row, ant] = lanes_of(p, q)
        row += 1
    return res.reshape(symbols, NB, lanes), symbols


def uplink_shifts(case):
    live = [case.exponent[layer] for layer in range(case.k) if case.gain[layer]]
    if not live:
        return [0, 127]
    low, high = min(live), max(live)
    return sorted({low - 1, high - 1, low, high, high + 1, 127, -128, low - 16, high - 15, low - 30, 7},
                  reverse=True)


def downlink_jobs(rng, case):
    res = np.zeros((2, NB, 16), dtype=np.uint32)
    res[:] = lanes_of(rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=(2, NB, 16)),
                      rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=(2, NB, 16)))
    return [TopJob(DIR_DL, case.algorithm, case.m, case.k, NB, NB, 2, 2, case.noise_var, case.reg_term, shift,
                   case.h[None].copy(), res.copy(), case.name) for shift in (0, -3)]


# Expected outputs by the recipe

def components(lanes):
    lanes = np.asarray(lanes, dtype=np.uint32)
    re = (lanes & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.int64)
    im = (lanes >> 16).astype(np.uint16).view(np.int16).astype(np.int64)
    return re, im


def expected_uplink(case, job, coverage):
    outputs, saturations = [], np.zeros(16, dtype=np.int64)
    failed = bool(case.block["failed"])
    rows = case.rows[:case.k, :case.m]
    for re_lanes in job.res.reshape(-1, job.in_lanes):
        xr, xi = components(re_lanes[:case.m])
        yr = rows[:, :, 0] @ xr - rows[:, :, 1] @ xi
        yi = rows[:, :, 0] @ xi + rows[:, :, 1] @ xr
        lanes = [(0, 0)] * 16
        for layer in range(case.k):
            gain = case.gain[layer]
            if failed or not gain:
                continue
            d = case.exponent[layer] - job.out_shift
            pair, hit = [], False
            for y in (int(yr[layer]), int(yi[layer])):
                u = y * gain
                out, saturated = egress_recipe(u, d)
                pair.append(out)
                hit = hit or saturated
                coverage.note(gain, d, u, out, saturated)
            lanes[layer] = tuple(pair)
            saturations[layer] += hit
        outputs.append(lanes)
    return outputs, saturations


def expected_downlink(case, job):
    block = case.block
    words = block["words"].astype(np.int64)
    outputs, saturated_antennas = [], 0
    for re_lanes in job.res.reshape(-1, 16):
        xr, xi = components(re_lanes[:case.k])
        lanes = [(0, 0)] * job.out_lanes
        for ant in range(case.m):
            if block["failed"]:
                break
            w = words[ant // 2, 16 * (ant % 2):16 * (ant % 2) + case.k]
            yr = int(w[:, 0] @ xr - w[:, 1] @ xi)
            yi = int(w[:, 0] @ xi + w[:, 1] @ xr)
            d = int(block["base_exp"][0]) - int(block["shift"][ant]) - job.out_shift
            (re, sat_re), (im, sat_im) = egress_recipe(yr, d), egress_recipe(yi, d)
            lanes[ant] = (re, im)
            saturated_antennas += sat_re or sat_im
        outputs.append(lanes)
    return outputs, saturated_antennas


class Coverage:
    def __init__(self):
        self.counts = {}

    def add(self, name, amount=1):
        self.counts[name] = self.counts.get(name, 0) + amount

    def note(self, gain, d, u, out, saturated):
        self.add("d > 0" if d > 0 else "d = 0" if d == 0 else "d < 0")
        if d >= 63:
            self.add("d clamped to 63")
        if 0 < d < 63 and u % (1 << d) == 1 << (d - 1):
            self.add("tie, positive" if u > 0 else "tie, negative")
        if saturated:
            self.add("saturated high" if out > 0 else "saturated low")
        elif out == 32767:
            self.add("32767 unsaturated")
        elif out == -32768:
            self.add("-32768 unsaturated")
        if gain == (1 << 16) - 1:
            self.add("components with g = 65535")


REQUIRED = ("d > 0", "d = 0", "d < 0", "d clamped to 63", "tie, positive", "tie, negative", "saturated high",
            "saturated low", "32767 unsaturated", "-32768 unsaturated")


# Checks

def pair_text(pair):
    return f"({pair[0]}, {pair[1]})"


def check_job(index, case, job, result, expected, errors, mismatched):
    label = f"job {index} ({case.name}, shift {job.out_shift})"
    outputs, saturations = expected
    block = case.block
    if result.code != 0:
        errors.append(f"{label}: completion code {result.code}")
    if len(result.outputs) != len(outputs):
        errors.append(f"{label}: {len(result.outputs)} output REs, {len(outputs)} expected")
        return
    differ, first = 0, None
    for re, lanes in enumerate(outputs):
        got_re, got_im = components(result.outputs[re])
        for lane, pair in enumerate(lanes):
            got = (int(got_re[lane]), int(got_im[lane]))
            if got != pair:
                differ += (got[0] != pair[0]) + (got[1] != pair[1])
                mismatched[lane] = mismatched.get(lane, 0) + 1
                first = first or f"RE {re} lane {lane} expected {pair_text(pair)} got {pair_text(got)}"
    if differ:
        errors.append(f"{label}: {differ} output components differ from the recipe, the first {first}")
    number = result.status & 0xFF
    for re, user in enumerate(result.users):
        want = (number << 8) | (USER_START if re == 0 else 0) | (USER_ZERO_BLOCK if block["failed"] else 0)
        if user & 0xFF1F != want:
            errors.append(f"{label} RE {re}: tuser 0x{user & 0xFFFF:04x}, expected 0x{want:04x}")
            break

    saturated = saturations.any() if case.direction == DIR_UL else saturations > 0
    want_flags = ((FLAG_DEAD if block["dead"] else 0) | (FLAG_WEAK if block["weak"] else 0)
                  | (FLAG_RETRIED if block["retries"] else 0) | (FLAG_PIVOT_FAIL if block["failed"] else 0)
                  | (FLAG_OUT_SAT if saturated else 0))
    if result.flags != want_flags:
        errors.append(f"{label}: completion flags 0x{result.flags:04x}, expected 0x{want_flags:04x}")

    record = result.records[0]
    want_record = (block["dead"], block["weak"], block["retries"],
                   (RECORD_FAILED if block["failed"] else 0) | (RECORD_DOWNLINK if case.direction == DIR_DL else 0),
                   block["s"])
    got_record = (record.dead, record.weak, record.retries, record.flags, record.s)
    if (record.value_bits != block["value"]).any() or got_record != want_record:
        errors.append(f"{label}: record dead, weak, retries, flags, s {got_record}, expected {want_record}, "
                      f"values {'equal' if (record.value_bits == block['value']).all() else 'differ'}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--harness", required=True)
    parser.add_argument("--bench-test", default="top_gain", help="the harness's test that runs a job file")
    parser.add_argument("--lib", default=None)
    parser.add_argument("--sweep", type=int, default=SWEEP)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = Model(args.lib)
    errors = []

    cases, sweeps = [], []
    for m, k in SHAPES:
        made, tally = cases_for(model, rng, m, k, errors, args.sweep)
        cases.extend(made)
        sweeps.append((m, k, tally))
    dl_h = random_h(rng, 64, 16)
    dl_case = Case("DL 64x16 MMSE", DIR_DL, ALG_MMSE, 64, 16, dl_h,
                   round(0.01 * largest_diagonal(dl_h, 64, 16)), 0)
    prepare(model, dl_case, errors)

    print("carried gains (g_k = 2^16 before the carry) in the candidate sweeps, per live layer:")
    for m, k, tally in sweeps:
        print(f"  {m}x{k}: " + ", ".join(f"{name} {carried} of {live}" for name, (carried, live) in tally.items()))

    jobs, plan = [], []
    for case in cases:
        block = case.block
        print(f"{case.name}: nv {case.noise_var}, reg {case.reg_term}, s {block['s']}, retries {block['retries']}, "
              f"failed {block['failed']}, dead {block['dead']:04x}, weak {block['weak']:04x}, carried {case.carried}")
        print(f"  gains {case.gain[:case.k]}")
        print(f"  F     {case.exponent[:case.k]}")
        for shift in uplink_shifts(case):
            res, symbols = uplink_res(rng, case, shift)
            jobs.append(TopJob(DIR_UL, case.algorithm, case.m, case.k, NB, NB, symbols, symbols, case.noise_var,
                               case.reg_term, shift, case.h[None].copy(), res, case.name))
            plan.append(case)
    for job in downlink_jobs(rng, dl_case):
        jobs.append(job)
        plan.append(dl_case)

    coverage = Coverage()
    expected = []
    for case, job in zip(plan, jobs):
        if case.direction == DIR_UL:
            expected.append(expected_uplink(case, job, coverage))
        else:
            expected.append(expected_downlink(case, job))

    for error in errors:
        print(f"FAIL: {error}")
    if errors:
        print(f"{len(errors)} checks of the model's store against the recipe failed")
        return 1

    if not os.access(args.harness, os.X_OK):
        print(f"FAIL: the harness {args.harness} is missing")
        return 1
    try:
        results = run_testbench(args.harness, args.bench_test, args.seed, jobs, test_folder(args.name))
    except RuntimeError as error:
        print(f"FAIL: {error}")
        return 1
    print(f"bit for bit against the reference: {len(jobs)} jobs passed")

    lanes_by_case = {}
    for index, (case, job, result, want) in enumerate(zip(plan, jobs, results, expected)):
        check_job(index, case, job, result, want, errors, lanes_by_case.setdefault(case.name, {}))
    for name, lanes in lanes_by_case.items():
        if lanes:
            print(f"{name}: lanes whose outputs differ (lane: REs) {dict(sorted(lanes.items()))}")

    print("egress cover over the uplink output components:")
    for name in sorted(coverage.counts):
        print(f"  {name}: {coverage.counts[name]}")
    carried = sum(case.carried for case in cases)
    excluded = sum(1 for case in cases for layer in range(case.k) if not case.gain[layer] and not case.block["failed"])
    print(f"{len(cases)} uplink blocks, {carried} layers with a carried gain, {excluded} excluded layers in blocks "
          f"that did not fail, {len(jobs)} jobs")
    for name in REQUIRED:
        if not coverage.counts.get(name):
            errors.append(f"cover: no output component with {name}")
    if not carried:
        errors.append("cover: no layer with a carried gain")
    for mask in ("weak", "dead"):
        if not any(case.block[mask] and not case.block["failed"] for case in cases):
            errors.append(f"cover: no {mask} layer in a block that did not fail")
    for case in cases:
        for layer in range(case.k):
            if case.gain[layer] and not GAIN_CARRY <= case.gain[layer] < 1 << 16:
                errors.append(f"{case.name} layer {layer}: gain {case.gain[layer]} out of range")

    return finish(errors, args.name, shown=40)


if __name__ == "__main__":
    sys.exit(main())
