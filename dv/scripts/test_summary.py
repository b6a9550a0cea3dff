#!/usr/bin/env python3
"""Summary of make test: one line per test, then the pass and fail counts."""

import argparse
import pathlib
import sys


def read_known(path):
    known = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{path}:{number}: a known issue needs a test name and a reason")
        known[parts[0]] = parts[1]
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known = read_known(args.known)
    passed, failed, known_failed, missing = [], [], [], []
    for name in args.tests:
        result_file = pathlib.Path(args.dir) / name / "result"
        result = result_file.read_text().strip() if result_file.is_file() else ""
        if result == "PASS":
            status = "PASS"
            passed.append(name)
        elif result not in ("FAIL", ""):
            status = f"FAIL (unreadable result '{result}')"
            failed.append(name)
        elif not result:
            status = "FAIL (no result)"
            missing.append(name)
            failed.append(name)
        elif name in known:
            status = f"FAIL, known issue: {known[name]}"
            known_failed.append(name)
        else:
            status = "FAIL"
            failed.append(name)
        print(f"{name:40s} {status}")

    for name in sorted(set(known) - set(args.tests)):
        print(f"{name:40s} listed as a known issue but not registered")

    print(f"{len(passed)} passed, {len(failed)} failed")
    if known_failed:
        print(f"{len(known_failed)} known issues: {' '.join(known_failed)}")
    if not args.tests:
        print("no tests registered")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
