#!/usr/bin/env python3
"""Checks the runs of the robustness shards and adds them up."""

import argparse
import os
import pathlib
import re
import shutil
import sys

CONDITION = re.compile(r"condition (.+?)\s+(\d+) jobs")
CODE = re.compile(r"code (\S+)\s+(\d+) jobs")
TOTAL = re.compile(r"robust total: seeds (\d+) to (\d+), (\d+) jobs in (\d+) batches, "
                   r"(\d+) unfaulted jobs identical to a fault-free run, (\d+) cycles")
MINUTES = re.compile(r"(\d+)m([\d.]+)s")


def cpu_seconds(text):
    """User and system time of the children, from the second line of bash's times."""
    lines = text.splitlines()
    values = MINUTES.findall(lines[1]) if len(lines) == 2 else []
    if len(values) != 2:
        raise ValueError("unreadable times")
    return sum(60 * int(minutes) + float(seconds) for minutes, seconds in values)


def read_shard(folder, name):
    """Counts and times of one run, or the reason it does not count."""
    needed = ["exit_code", "log", "times", "started", "finished"]
    missing = [file for file in needed if not (folder / file).is_file()]
    if missing:
        return None, f"no run ({', '.join(missing)} missing in {folder})"
    exit_code = (folder / "exit_code").read_text().strip()
    lines = (folder / "log").read_text().splitlines()
    failures = [line for line in lines if line.startswith("FAIL ")]
    if exit_code != "0":
        return None, f"exit {exit_code}" + (f", {failures[0]}" if failures else "")
    if f"TEST PASSED {name}" not in lines:
        return None, "no pass line in the log"

    shard = {"conditions": {}, "codes": {}, "total": None}
    for line in lines:
        if match := CONDITION.fullmatch(line):
            shard["conditions"][match[1]] = int(match[2])
        elif match := CODE.fullmatch(line):
            shard["codes"][match[1]] = int(match[2])
        elif match := TOTAL.fullmatch(line):
            shard["total"] = [int(value) for value in match.groups()]
    if not shard["conditions"] or not shard["codes"] or shard["total"] is None:
        return None, "counts or total line missing from the log"
    jobs = shard["total"][2]
    if sum(shard["conditions"].values()) != jobs or sum(shard["codes"].values()) != jobs:
        return None, "condition or status counts do not add up to the shard's jobs"
    try:
        shard["cpu"] = cpu_seconds((folder / "times").read_text())
        shard["wall"] = float((folder / "finished").read_text()) - float((folder / "started").read_text())
    except ValueError as error:
        return None, f"times: {error}"
    return shard, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder of the shard runs")
    parser.add_argument("--name", required=True, help="test name for the pass line")
    parser.add_argument("--jobs", type=int, required=True, help="jobs that the shards must add up to")
    parser.add_argument("shards", nargs="+")
    args = parser.parse_args()

    problems = []
    shards = {}
    for name in args.shards:
        shard, problem = read_shard(pathlib.Path(args.dir) / name, name)
        if problem:
            problems.append(f"{name}: {problem}")
        else:
            shards[name] = shard

    # A coverage build leaves counts in the run folder, and make coverage looks for them in the test's own
    counts = pathlib.Path(args.dir) / args.shards[0] / "coverage.dat"
    if len(args.shards) == 1 and counts.is_file() and os.environ.get("LM_TEST_DIR"):
        shutil.copy(counts, pathlib.Path(os.environ["LM_TEST_DIR"]) / "coverage.dat")

    # Per shard
    print(f"{'shard':20s} {'seeds':>11s} {'jobs':>6s} {'identical':>9s} {'cycles':>10s} {'wall s':>7s} {'CPU s':>7s}")
    for name, shard in shards.items():
        low, high, jobs, _, clean, cycles = shard["total"]
        print(f"{name:20s} {low:5d}-{high:<5d} {jobs:6d} {clean:9d} {cycles:10d} {shard['wall']:7.1f} {shard['cpu']:7.1f}")

    # Seed ranges must not overlap
    ranges = sorted((shard["total"][0], shard["total"][1], name) for name, shard in shards.items())
    for (_, high_a, name_a), (low_b, _, name_b) in zip(ranges, ranges[1:]):
        if low_b <= high_a:
            problems.append(f"{name_a} and {name_b} share seeds {low_b} to {high_a}")

    # Totals
    conditions, codes = {}, {}
    for shard in shards.values():
        for key, count in shard["conditions"].items():
            conditions[key] = conditions.get(key, 0) + count
        for key, count in shard["codes"].items():
            codes[key] = codes.get(key, 0) + count
    for key, count in conditions.items():
        print(f"condition {key:15s} {count:6d} jobs")
    for key, count in codes.items():
        print(f"code {key:10s} {count:6d} jobs")
    jobs = sum(shard["total"][2] for shard in shards.values())
    clean = sum(shard["total"][4] for shard in shards.values())
    print(f"total: {len(shards)} of {len(args.shards)} shards passed, {jobs} jobs, "
          f"{clean} unfaulted jobs identical to a fault-free run")
    if shards:
        print(f"times: longest shard {max(shard['wall'] for shard in shards.values()):.0f} s wall, "
              f"{sum(shard['cpu'] for shard in shards.values()):.0f} s CPU over the shards that passed")

    if not problems and jobs != args.jobs:
        problems.append(f"the shards ran {jobs} jobs, not {args.jobs}")
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
