#!/usr/bin/env python3
"""Table of every layout of make pnr: pnr_summary.py PNR_DIR UNIT.."""

import re
import sys
from pathlib import Path


def main():
    work, units = Path(sys.argv[1]), sys.argv[2:]
    print(f"{'layout':<16}{'result':<9}{'WC setup':>11}{'WC hold':>10}{'BC setup':>11}{'BC hold':>10}"
          f"{'violations':>12}")
    failed = 0
    for unit in units:
        status = work / "status" / unit
        lines = status.read_text().split("\n") if status.is_file() else ["NOT RUN"]
        result = lines[0].strip()
        slacks, violations = {}, ""
        summary = work / unit / "summary.txt"
        if summary.is_file():
            for line in summary.read_text().splitlines():
                match = re.match(r"(WC|BC)\s+(setup|hold)\s+(-?[\d.]+) ps\s+(-?[\d.]+) ps$", line)
                if match:
                    slacks[match.group(1), match.group(2)] = min(float(match.group(3)),
                                                                 float(match.group(4)))
                match = re.match(r"routing violations (\d+)$", line)
                if match:
                    violations = match.group(1)
        if result == "PASS" and (len(slacks) != 4 or not violations):
            result = "FAIL"
        if "no abstract" in lines:
            result += ", no abstract"
        if result != "PASS":
            failed += 1
        figures = [f"{slacks[key]:.1f}" if key in slacks else "-" for key in
                   (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))]
        print(f"{unit:<16}{result:<9}{figures[0]:>11}{figures[1]:>10}{figures[2]:>11}{figures[3]:>10}"
              f"{violations or '-':>12}")
    print(f"{len(units) - failed} of {len(units)} layouts meet timing and routing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
