#!/usr/bin/env python3
"""Equivalence proof of a mutation row: eqy between rtl/ and a copy of it with the row applied, or a sweep."""

import argparse
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import mutants  # noqa: E402


# Rows proved by an exhaustive sweep of the unit in Verilator: the harness, its sources and the input count
SWEEPS = {
    "m047": ("m047_sweep", ["rtl/lm_pkg.sv", "rtl/lm_fp32_fma.sv", "rtl/lm_sfu_table.sv", "rtl/lm_sfu.sv"], 1 << 32),
}


def sweep(ident, row, work, jobs):
    """Build the sweep harness from rtl/ and run the whole input range split over jobs parts."""
    name, sources, count = SWEEPS[ident]
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = mutants.locate(lines, int(row["line"]), row["old"])
    if index is None:
        print(f"{ident}: line not found in {row['file']}")
        return False
    work.mkdir(parents=True)
    here = Path(__file__).resolve().parent
    build = [mutants.VERILATOR, "--cc", "--exe", "--build", "-j", str(jobs), "--x-assign", "fast", "--x-initial", "fast",
             "--top-module", name, "--Mdir", str(work / "obj"), "-o", "sweep", "-CFLAGS", "-O2",
             *[str(ROOT / source) for source in sources], str(here / f"{name}.sv"), str(here / f"{name}.cpp")]
    with open(work / "build.log", "w") as handle:
        if subprocess.run(build, cwd=work, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
            print(f"{ident}: the sweep harness did not build, log {(work / 'build.log').relative_to(ROOT)}")
            return False

    # Each part must end on its summary line with exit 0
    start = time.time()
    bounds = [count * part // jobs for part in range(jobs + 1)]
    parts = []
    for part in range(jobs):
        log = open(work / f"part{part}.log", "w")
        parts.append((subprocess.Popen([str(work / "obj/sweep"), hex(bounds[part]), hex(bounds[part + 1])], cwd=work,
                                       stdout=log, stderr=subprocess.STDOUT), log))
    passed = True
    for part, (process, log) in enumerate(parts):
        code = process.wait()
        log.close()
        text = (work / f"part{part}.log").read_text().splitlines()
        summary = text[-1] if text else "no output"
        passed = passed and code == 0 and summary.startswith("x 0x")
        print(f"{ident} part {part}: exit {code}, {summary}")
    minutes = (time.time() - start) / 60
    print(f"{ident}: {'PASS' if passed else 'FAIL'} (sweep of {count} inputs in {minutes:.0f} minutes, line {index + 1})")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to prove, by default every row whose status names an eqy proof")
    parser.add_argument("--work", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.read_table(ROOT / mutants.TABLE)}
    ids = args.ids or [ident for ident, row in rows.items()
                       if row["status"].startswith("equivalent:") and ".eqy" in row["status"]]
    if not ids:
        sys.exit("prove: no row names an eqy proof")
    failing = 0
    for ident in ids:
        if ident in SWEEPS:
            harness = f"dv/mutants/equiv/{SWEEPS[ident][0]}.sv"
            if ident not in rows or harness not in rows[ident]["status"]:
                sys.exit(f"prove: no row {ident} or its status does not name {harness}")
            work = ROOT / args.work / ident
            if work.exists():
                shutil.rmtree(work)
            failing += not sweep(ident, rows[ident], work, args.jobs)
            continue
        config = Path(__file__).resolve().parent / f"{ident}.eqy"
        if ident not in rows or not config.exists():
            sys.exit(f"prove: no row {ident} or no {config.name}")
        row = rows[ident]
        if f"dv/mutants/equiv/{ident}.eqy" not in row["status"]:
            sys.exit(f"prove: the status of {ident} does not name dv/mutants/equiv/{ident}.eqy")

        # Gold is rtl/ as it is, gate the same files with the row applied
        work = ROOT / args.work / ident
        if work.exists():
            shutil.rmtree(work)
        for side in ("gold", "gate"):
            shutil.copytree(ROOT / "rtl", work / side / "rtl")
        path = work / "gate" / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = mutants.locate(lines, int(row["line"]), row["old"])
        if index is None:
            sys.exit(f"prove: {ident}: line not found in {row['file']}")
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        # Only a PASS of every partition counts
        log = work / "eqy.log"
        with open(log, "w") as handle:
            code = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "proof", str(config)], cwd=work,
                                  stdout=handle, stderr=subprocess.STDOUT).returncode
        # eqy leaves an empty file named after the outcome in its folder
        status = next((name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                       if (work / "proof" / name).exists()), "no status")
        passed = code == 0 and status == "PASS"
        failing += not passed
        print(f"{ident}: {status} (eqy exit {code}, line {index + 1}), log {log.relative_to(ROOT)}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
