#!/usr/bin/env python3
"""Merge the coverage counts of make coverage, apply the exclusions and summarize the RTL."""

import argparse
import collections
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"


def fail(message):
    print(f"coverage FAILED: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("'", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            points.append((fields, int(count)))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as data:
        data.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            body = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            data.write(f"C '{body}' {count}\n")


def statement_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Lines of FILE REASON, FILE:FIRST-LAST REASON or FILE /PATTERN/ REASON; a pattern picks the
    points that start on a line it matches, so the entry survives edits above it."""
    exclusions = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+?)(?::(\d+)-(\d+))?(?:\s+/(.+?)/)?\s+(\S.*)", line)
            if not match:
                fail(f"{path}:{number}: expected FILE[:FIRST-LAST] [/PATTERN/] REASON")
            source, first, last, pattern, reason = match.groups()
            if not os.path.exists(source):
                fail(f"{path}:{number}: no file {source}")
            lines = None
            if first:
                lines = set(range(int(first), int(last) + 1))
            if pattern:
                with open(source, encoding="utf-8") as rtl:
                    lines = {index for index, text in enumerate(rtl, 1) if re.search(pattern, text)}
            exclusions.append({"where": f"{path}:{number}", "file": source, "lines": lines,
                               "place": line.split(None, 1)[0] + (f" /{pattern}/" if pattern else ""),
                               "reason": reason, "points": 0})
    return exclusions


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and (exclusion["lines"] is None or line in exclusion["lines"]):
            return exclusion
    return None


def read_known(path):
    known = set()
    with open(path, encoding="utf-8") as text:
        for line in text:
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def test_plan_points(path, folders, results):
    """Each line: TEST checked|stimulus|/PATTERN/ POINT. The test must be counted and pass, and a pattern
    must match a line of its log."""
    by_point, problems = {}, []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+)\s+(checked|stimulus|/.+?/)\s+(\S.*)", line)
            if not match:
                fail(f"{path}:{number}: expected TEST checked|stimulus|/PATTERN/ POINT")
            test, evidence, point = match.groups()
            if test not in folders:
                problems.append(f"{path}:{number}: {test} is not a counted test")
                by_point.setdefault(point, []).append(f"    {test}: not counted")
                continue
            shown = []
            if evidence.startswith("/"):
                log = os.path.join(folders[test], "log")
                if os.path.exists(log):
                    pattern = re.compile(evidence[1:-1])
                    with open(log, encoding="utf-8", errors="replace") as text_log:
                        shown = [entry.strip() for entry in text_log if pattern.search(entry)]
                if not shown:
                    problems.append(f"{path}:{number}: no line of the log of {test} matches {evidence}")
            if results[test] != "PASS":
                problems.append(f"{path}:{number}: {test} did not pass")
            detail = "; ".join(shown) if shown else ("no matching log line" if evidence.startswith("/") else evidence)
            by_point.setdefault(point, []).append(f"    {test} {results[test]}, {detail}")
    lines = []
    for point, tests in by_point.items():
        lines += [f"  {point}"] + tests
    return lines or ["  none"], problems


def unit_of(source):
    name = os.path.basename(source)[:-3]
    parts = name.split("_")
    return parts[1] if len(parts) > 1 and parts[0] == "lm" else name


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(hit_lines, all_lines, hit_branches, all_branches):
    return (f"{hit_lines:6d} {all_lines:6d} {percent(hit_lines, all_lines):6.1f}%  "
            f"{hit_branches:6d} {all_branches:6d} {percent(hit_branches, all_branches):6.1f}%")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--objects", nargs="+", required=True, help="folders that hold the Verilator builds")
    parser.add_argument("--tests", nargs="+", required=True, help="the folder of each counted test")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    known = read_known(args.known)

    # Runs
    run_lines = []
    broken = []
    failed = []
    data_files = []
    results = {}
    folders = {}
    for folder in args.tests:
        test = os.path.basename(folder.rstrip("/"))
        folders[test] = folder
        result_path = os.path.join(folder, "result")
        result = open(result_path).read().strip() if os.path.exists(result_path) else "NOT RUN"
        results[test] = result
        if result != "PASS":
            if test in known:
                result += ", known issue"
            else:
                failed.append(test)
        data = os.path.join(folder, "coverage.dat")
        if os.path.exists(data) and os.path.getsize(data) > 0:
            data_files.append(data)
        else:
            broken.append(test)
            result += ", no coverage data"
        run_lines.append(f"  {test:28s} {result}  ({folder})")
    print("runs:")
    print("\n".join(run_lines))
    if broken:
        fail(f"no coverage data from {' '.join(broken)} (not run, build failed, crashed or timed out, see its log)")

    # Merge
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
    exclusions = read_exclusions(args.exclusions)

    # Points of the RTL merged over instances and runs
    counts = collections.Counter()
    kept = []
    cover_points = collections.Counter()
    for fields, count in read_points(merged):
        source = fields["f"]
        kind = fields.get("t", "")
        if kind == "user":
            cover_points[(source, int(fields["l"]), fields.get("o", ""), fields.get("h", ""))] += count
            continue
        if not source.startswith(RTL_PREFIX) or kind not in ("line", "branch"):
            continue
        exclusion = excluded(exclusions, source, int(fields["l"]))
        if exclusion:
            exclusion["points"] += 1
            continue
        kept.append((fields, count))
        counts[(source, int(fields["l"]), fields["n"], kind, fields.get("o", ""))] += count

    stale = [e["where"] for e in exclusions if e["points"] == 0]
    if stale:
        fail(f"exclusions that match no coverage point: {' '.join(stale)}")

    # Lines and branches per file
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    spans = {}
    for fields, _ in kept:
        key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""))
        spans.setdefault(key, statement_lines(fields))
    for key, count in counts.items():
        source, _, _, kind, _ = key
        for line in spans[key]:
            if excluded(exclusions, source, line):
                continue
            line_hits[source][line] = line_hits[source].get(line, False) or count > 0
        if kind == "branch":
            branches[source][0] += count > 0
            branches[source][1] += 1

    # Every RTL file with a module must be read by at least one build. Modules of wiring alone carry
    # no line or branch point and are listed as such.
    built = set()
    for top in args.objects:
        for folder, _, names in os.walk(top):
            for name in names:
                if name.endswith("__ver.d"):
                    text = " " + open(os.path.join(folder, name)).read()
                    built.update(re.findall(r"(?<=\s)rtl/\S+\.sv", text))
    unbuilt = []
    pointless = []
    for name in sorted(os.listdir("rtl")):
        source = RTL_PREFIX + name
        if not name.endswith(".sv") or source in line_hits:
            continue
        if not re.search(r"^\s*module\s", open(source).read(), re.M):
            continue
        (pointless if source in built else unbuilt).append(source)

    # Summary
    header = f"{'':28s} {'lines':>6s} {'of':>6s} {'':7s}  {'branch':>6s} {'of':>6s}"
    table = [header]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    rows = []
    for source in sorted(line_hits):
        hit_lines = sum(line_hits[source].values())
        all_lines = len(line_hits[source])
        hit_branches, all_branches = branches[source]
        row = [hit_lines, all_lines, hit_branches, all_branches]
        rows.append((os.path.basename(source)[:-3], row))
        for index, value in enumerate(row):
            units[unit_of(source)][index] += value
            total[index] += value
    table.append("module")
    table += [f"  {name:26s} {figures(*row)}" for name, row in rows]
    table.append("unit")
    table += [f"  {unit:26s} {figures(*row)}" for unit, row in sorted(units.items())]
    table.append(f"  {'rtl':26s} {figures(*total)}")

    table.append("modules without line or branch points")
    table += [f"  {os.path.basename(source)[:-3]}" for source in pointless] or ["  none"]
    table.append("cover points")
    if cover_points:
        table += [f"  {count:8d}  {source}:{line} {label} ({scope})"
                  for (source, line, label, scope), count in sorted(cover_points.items())]
    else:
        table.append("  none")
    table.append("cover points of the test plan")
    point_lines, point_problems = test_plan_points(args.points, folders, results)
    table += point_lines
    table.append("exclusions")
    for exclusion in exclusions:
        table.append(f"  {exclusion['place']} ({exclusion['points']} points): {exclusion['reason']}")
    if not exclusions:
        table.append("  none")

    summary = "\n".join(table) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as text:
        text.write("\n".join(run_lines) + "\n\n" + summary)
    print(summary, end="")

    # Annotated sources of the RTL, exclusions removed
    rtl_data = os.path.join(args.out, "rtl.dat")
    write_points(rtl_data, kept)
    annotated = os.path.join(args.out, "annotated")
    subprocess.run(["rm", "-rf", annotated], check=True)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1", rtl_data],
                   check=True, stdout=subprocess.DEVNULL)
    print(f"annotated sources in {annotated}, summary in {os.path.join(args.out, 'summary.txt')}")

    # Verdict
    problems = []
    if failed:
        problems.append(f"tests failed that are no known issue: {' '.join(failed)}")
    problems += point_problems
    if unbuilt:
        problems.append(f"no coverage run builds {' '.join(unbuilt)}")
    never = [f"{source}:{line}" for (source, line, _, _), count in cover_points.items() if count == 0]
    if never:
        problems.append(f"cover points never hit: {' '.join(never)}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    low = [f"{unit} (lines {percent(row[0], row[1]):.1f}%, branches {percent(row[2], row[3]):.1f}%)"
           for unit, row in sorted(units.items())
           if percent(row[0], row[1]) < args.min or percent(row[2], row[3]) < args.min]
    if low:
        problems.append(f"{args.min:g}% of lines and of branches is required in every unit: {', '.join(low)}")
    if problems:
        fail("; ".join(problems))
    print(f"coverage passed: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")


if __name__ == "__main__":
    main()
