#!/usr/bin/env python3
"""Uplink MMSE accuracy of lm_top against a float64 MMSE of the same H and samples, per layer."""

import argparse
import math
import sys

import numpy as np

from accuracy import FULL_SCALE, OUTPUT_LEVEL, SAMPLE_RMS, constellation, make_channel
from top_jobs import ALG_MMSE, DIR_UL, TopJob, lane_values, lanes_of, lanes_saturated, run_testbench, test_folder

M = 64
K = 16
TARGETS = ((1e3, -40.0), (1e5, -30.0))
NB = 16
NT = 14
HISTOGRAM_EDGES = np.arange(-90.0, -24.0, 5.0)


def make_block(rng, target):
    """One 64x16 block of NB x NT REs, as the model's accuracy check builds them."""
    h, hi, gram, noise_var, cond = make_channel(rng, target)
    res = NB * NT
    orders = rng.choice([4, 16], size=K)
    symbols = np.stack([constellation(rng, int(order), res) for order in orders])
    amplitude = SAMPLE_RMS / math.sqrt(np.mean(np.sum(np.abs(hi) ** 2, axis=1)))
    tx = symbols * amplitude
    noise = math.sqrt(noise_var * amplitude**2 / 2) * (rng.normal(size=(M, res)) + 1j * rng.normal(size=(M, res)))
    rx = hi @ tx + noise
    x = np.round(rx.real) + 1j * np.round(rx.imag)
    if max(np.max(np.abs(x.real)), np.max(np.abs(x.imag))) >= 32767:
        raise RuntimeError("antenna samples clipped, lower SAMPLE_RMS")
    out_shift = int(round(math.log2(OUTPUT_LEVEL / amplitude)))

    lanes = lanes_of(x.real.T, x.imag.T).reshape(NT, NB, M)
    job = TopJob(DIR_UL, ALG_MMSE, M, K, NB, NB, NT, NT, noise_var, 0, out_shift, h[None].copy(), lanes,
                 f"condition {cond:.3g}")
    return job, dict(hi=hi, gram=gram, noise_var=noise_var, cond=cond, x=x, tx=tx)


def layer_errors(job, result, block):
    """Error power of each layer relative to its signal power, in dB, against the unbiased float64 MMSE."""
    if result.code != 0 or result.records[0].failed or result.records[0].dead or result.records[0].weak:
        record = result.records[0]
        raise RuntimeError(f"block {job.label}: code {result.code}, failed {int(record.failed)}, "
                           f"dead {record.dead:04x}, weak {record.weak:04x}")
    outputs = result.outputs[:, :K]
    saturated = int(np.count_nonzero(lanes_saturated(outputs)))
    out = lane_values(outputs).T * 2.0**-job.out_shift

    ginv = np.linalg.inv(block["gram"] + block["noise_var"] * np.eye(K))
    bias = 1.0 - block["noise_var"] * np.real(np.diag(ginv))
    ref = (ginv @ block["hi"].conj().T @ block["x"]) / bias[:, None]

    signal = np.mean(np.abs(block["tx"]) ** 2, axis=1)
    error = np.mean(np.abs(out - ref) ** 2, axis=1)
    return 10.0 * np.log10(error / signal), saturated


def histogram_line(errors):
    counts, _ = np.histogram(errors, bins=np.concatenate([[-np.inf], HISTOGRAM_EDGES, [np.inf]]))
    labels = [f"< {HISTOGRAM_EDGES[0]:.0f}"]
    labels += [f"{low:.0f} to {high:.0f}" for low, high in zip(HISTOGRAM_EDGES[:-1], HISTOGRAM_EDGES[1:])]
    labels += [f">= {HISTOGRAM_EDGES[-1]:.0f}"]
    return ", ".join(f"{label}: {count}" for label, count in zip(labels, counts) if count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--harness", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    jobs, blocks, targets = [], [], []
    for target, _ in TARGETS:
        for _ in range(args.channels):
            job, block = make_block(rng, target)
            jobs.append(job)
            blocks.append(block)
            targets.append(target)

    try:
        results = run_testbench(args.harness, args.name, args.seed, jobs, test_folder(args.name))
    except RuntimeError as error:
        print(f"FAIL: {error}")
        return 1

    print(f"{M}x{K} uplink MMSE through lm_top, {args.channels} channels of {NB * NT} REs per condition number, "
          f"samples at {SAMPLE_RMS:.0f} rms, H at {FULL_SCALE:.0f} full scale")
    print("error of each layer relative to its signal power, dB, against the unbiased float64 MMSE")
    passed = True
    for target, limit in TARGETS:
        errors, conds, saturated = [], [], 0
        for job, result, block, at in zip(jobs, results, blocks, targets):
            if at != target:
                continue
            try:
                db, count = layer_errors(job, result, block)
            except RuntimeError as error:
                print(f"FAIL: {error}")
                return 1
            errors.extend(db)
            conds.append(block["cond"])
            saturated += count
        errors = np.array(errors)
        worst = float(np.max(errors))
        print(f"loaded condition number {min(conds):.3g} to {max(conds):.3g}, {len(errors)} layers: "
              f"worst {worst:.1f}, 99th percentile {np.percentile(errors, 99):.1f}, "
              f"median {np.median(errors):.1f}, limit {limit:.0f}")
        print(f"  histogram: {histogram_line(errors)}")
        if saturated:
            print(f"  {saturated} saturated output samples")
        if not worst <= limit:
            print(f"FAIL: worst layer error {worst:.1f} dB is above {limit:.0f} dB at condition number {target:.0e}")
            passed = False
    if not passed:
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
