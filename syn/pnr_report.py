#!/usr/bin/env python3
"""Print the layout figures of one flow run: pnr_report.py WORK_DIR UNIT [BLOCK..]."""

import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("lm: "):
            name = line[4:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def slack(lines, name):
    if any("No paths found" in line for line in lines):
        raise ReportError(f"no path in section '{name}'")
    values = []
    for line in lines:
        match = re.match(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$", line)
        if match:
            values.append(float(match.group(1)))
        elif "slack" in line:
            raise ReportError(f"unparsed line in section '{name}': {line.strip()}")
    if not values:
        raise ReportError(f"no slack in section '{name}'")
    return min(values)


def main():
    if len(sys.argv) < 3:
        raise ReportError("usage: pnr_report.py WORK_DIR UNIT [BLOCK..]")
    work, unit, blocks = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    results = work / "results" / "asap7" / unit / "base"

    # Corner timing, area and cells from the summary of the final report
    summary = sections(read(reports / "6_lm_summary.rpt"))
    rows = []
    for corner in ("WC", "BC"):
        for delay, check in (("max", "setup"), ("min", "hold")):
            figures = []
            for group in ("all", "reset"):
                name = f"{group} paths {corner} {delay}"
                if name not in summary:
                    raise ReportError(f"no section '{name}'")
                figures.append(slack(summary[name], name))
            rows.append((corner, check, *figures))

    area_match = None
    for line in summary.get("area", []):
        area_match = re.match(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", line.strip())
        if area_match:
            break
        if line.strip():
            raise ReportError(f"unparsed area line: {line.strip()}")
    if not area_match:
        raise ReportError("no design area")

    cells = {}
    for line in summary.get("cells", []):
        match = re.match(r"\s+(\S.*?)\s+(\d+)\s+([\d.]+)\s*$", line)
        if match:
            cells[match.group(1)] = int(match.group(2))
        elif line.strip() and not line.startswith("Cell type report"):
            raise ReportError(f"unparsed cell line: {line.strip()}")
    if "Total" not in cells:
        raise ReportError("no cell total")
    macros = cells.get("Macro", 0)
    placed = cells["Total"] - cells.get("Fill cell", 0) - cells.get("Tap cell", 0)

    # Violations left by the detailed router: its last count
    counts = re.findall(r"Number of violations = (\d+)\.", read(logs / "5_2_route.log"))
    if not counts:
        raise ReportError("no violation count in the detailed route log")
    read(reports / "5_route_drc.rpt")

    # Instances of each block in the routed netlist
    block_counts = {}
    if blocks:
        netlist = read(results / "6_final.v")
        for block in blocks:
            count = len(re.findall(rf"^\s*{re.escape(block)}\s+\S+\s*\(", netlist, re.MULTILINE))
            if count == 0:
                raise ReportError(f"no instance of block {block} in the routed netlist")
            block_counts[block] = count

    print(f"layout of {unit}")
    print(f"{'corner':<8}{'check':<8}{'worst slack':>14}{'reset slack':>14}")
    for corner, check, worst, reset in rows:
        print(f"{corner:<8}{check:<8}{worst:>11.1f} ps{reset:>11.1f} ps")
    print(f"area {float(area_match.group(1)):.0f} um2, utilization {area_match.group(2)} %")
    print(f"cells {placed} without fillers and taps, macros {macros}")
    for block, count in block_counts.items():
        print(f"block {block} {count}")
    print(f"routing violations {counts[-1]}")
    failed = [row for row in rows if min(row[2], row[3]) < 0] or int(counts[-1]) > 0
    print("layout " + ("MISSES" if failed else "MEETS") + " timing and routing")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        sys.exit(1)
