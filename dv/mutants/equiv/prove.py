#!/usr/bin/env python3
"""Equivalence proof of a mutation row: eqy between rtl/ and a copy of it with the row applied."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import mutants  # noqa: E402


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
