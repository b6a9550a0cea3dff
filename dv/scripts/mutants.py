#!/usr/bin/env python3
"""Mutation tests: draw one-line RTL faults into the table, and run each on a copy of the repository."""

import argparse
import concurrent.futures
import csv
import fnmatch
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = "dv/mutants/mutants.tsv"
UNITS = "dv/mutants/units.tsv"
WORK = "build/mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status"]
TABLE_NOTE = "# Deliberate test bugs: one-line RTL faults, applied only to copies in build/mutants/"
CLASSES = ["control", "datapath"]
WINDOW = 5
ROW_LIMIT = 3600
TOP = "top"
TOP_LIMIT = 7200
VERILATOR = os.environ.get("VERILATOR", "verilator")

# Fault operators: pattern on the code part of a line, and its replacement
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"(?<![=!])!=(?!=)", "=="),
    (r"(?<!<)<(?![<=])", "<="),
    (r"(?<![>=])>=", ">"),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&~])&(?![&=])", "|"),
    (r"(?<![|~])\|(?![|=-])", "&"),
    (r"(?<!\+)\+(?![+=:])", "-"),
    (r"(?<!-)-(?![-=:>])", "+"),
    (r"(?<!\^)~(?![&|^])", ""),
    (r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    (r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    (r"(?<!>)>>(?![>=])", "<<"),
    (r"\+(\s*)1(?![\w'.])", r"+\g<1>2"),
]

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|parameter|"
    r"localparam|typedef|import|export|module|package|function|task|struct|enum|union|var)\b"
    r"|^(\w+::)?\w+_t\b|^[.}]")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|warning|info|display)")
CONSTANT_LEFT = re.compile(r"\b([A-Z][A-Z0-9_]*|\d+)\s*$")
CONSTANT_RIGHT = re.compile(r"\s*([A-Z][A-Z0-9_]*|\d+)\b(?!')")
STRING = re.compile(r'"(\\.|[^"\\])*"')


# Tables
def read_tsv(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if None in row or None in row.values():
            sys.exit(f"{path}: row {row} has the wrong number of columns")
    return rows


def read_table(path):
    return read_tsv(path) if path.exists() else []


def read_units(path):
    units = read_tsv(path)
    for unit in units:
        if unit["class"] not in CLASSES or unit["ci"] not in ("yes", "no"):
            sys.exit(f"{path}: bad class or ci for unit {unit['unit']}")
    return units


def unit_of(units, stem):
    for unit in units:
        if any(fnmatch.fnmatch(stem, pattern) for pattern in unit["files"].split(",")):
            return unit
    return None


# Candidate lines
def code_part(text):
    masked = STRING.sub(lambda m: '"' + " " * (len(m.group()) - 2) + '"', text)
    return masked.split("//", 1)[0]


def outside_brackets(code):
    """code with every index and part select blanked, so their arithmetic is never mutated."""
    depth, kept = 0, []
    for char in code:
        depth += char == "["
        kept.append(char if depth == 0 else " ")
        depth -= char == "]" and depth > 0
    return "".join(kept)


def faults(text):
    code = outside_brackets(code_part(text))
    found = []
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            # Skip arithmetic between two constants, which only changes a width or a count
            if match.group().startswith(("+", "-")) and CONSTANT_LEFT.search(code[:match.start()]) \
                    and CONSTANT_RIGHT.match(code[match.start() + 1:]):
                continue
            found.append(text[:match.start()] + match.expand(replacement) + text[match.end():])
    return found


def candidates(path):
    """Yield (line number, stripped text, faults) for every line that may be mutated."""
    conditions = []
    in_block_comment = in_header = translate_off = False
    until_semicolon = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()

        # Comments and preprocessor
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if re.search(r"(synthesis|pragma)\s+translate_off", text):
            translate_off = True
        if re.search(r"(synthesis|pragma)\s+translate_on", text):
            translate_off = False
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            kind, name = directive.groups()
            # Only the simulation side of a SYNTHESIS guard is skipped
            if kind in ("ifdef", "ifndef"):
                conditions.append([name == "SYNTHESIS", kind == "ifndef" and name == "SYNTHESIS"])
            elif kind == "endif" and conditions:
                conditions.pop()
            elif conditions:
                conditions[-1][1] = conditions[-1][0] and kind == "else" and not conditions[-1][1]
            continue
        code = code_part(text).strip()
        if not code or code.startswith("`") or any(skip for _, skip in conditions) or translate_off:
            continue

        # Port lists, declarations and assertions, which may run over several lines
        if re.match(r"(module|interface)\b", code):
            in_header = not code.endswith(";")
            continue
        if in_header:
            in_header = not code.endswith(");")
            continue
        if until_semicolon:
            until_semicolon = not code.endswith(";")
            continue
        if DECLARATION.match(code) or ASSERTION.search(code):
            until_semicolon = not code.endswith((";", "begin", "end"))
            continue

        found = faults(text)
        if found and "\t" not in text:
            yield number, text, found


def locate(lines, line, old):
    """Index of the line holding old, nearest to the recorded line, or None."""
    for offset in sorted(range(-WINDOW, WINDOW + 1), key=abs):
        index = line - 1 + offset
        if 0 <= index < len(lines) and lines[index].strip() == old:
            return index
    return None


# Draw
def random_stream(path, seed, name):
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{name}:{block}".encode()).digest())


def shuf(work, seed, name, count, wanted):
    """wanted indices below count, picked by GNU shuf from a stream made from the seed and name"""
    listing = work / f"{name}.txt"
    listing.write_text("".join(f"{index}\n" for index in range(count)))
    source = work / f"{name}.random"
    random_stream(source, seed, name)
    picked = subprocess.run(["shuf", "-n", str(wanted), f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True).stdout.split()
    return [int(index) for index in picked]


def draw(args):
    table_path = ROOT / args.table
    units = read_units(ROOT / args.units_file)
    rows = read_table(table_path)
    if args.class_count:
        # Rows removed from one class are replaced in that class, so the split stays half and half
        counts = {name: 0 for name in CLASSES}
        for name, count in args.class_count:
            if name not in CLASSES or not count.isdigit():
                sys.exit(f"draw: bad --class-count {name} {count}")
            counts[name] = int(count)
        if args.count is not None or not sum(counts.values()):
            sys.exit("draw: give either --count or a nonzero --class-count")
    elif args.count is None or args.count <= 0 or args.count % 2:
        sys.exit("draw: --count must be even, half control and half datapath")
    else:
        counts = {name: args.count // 2 for name in CLASSES}

    # Lines already in the table, where they were and where they are now
    taken = set()
    for row in rows:
        taken.add((row["file"], int(row["line"])))
        path = ROOT / row["file"]
        if path.exists():
            index = locate(path.read_text().splitlines(), int(row["line"]), row["old"])
            if index is not None:
                taken.add((row["file"], index + 1))

    # Candidates by class
    pool = {name: [] for name in CLASSES}
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        unit = unit_of(units, path.stem)
        file = path.relative_to(ROOT).as_posix()
        if unit is None or any(fnmatch.fnmatch(file, pattern) for pattern in args.exclude or []):
            continue
        for number, text, found in candidates(path):
            if (file, number) not in taken:
                pool[unit["class"]].append((file, number, text, found, unit))
    missing = sorted({c[4]["unit"] for cs in pool.values() for c in cs if c[4]["test"] in ("", "-")})
    if missing:
        sys.exit(f"draw: no test named in {args.units_file} for units: {' '.join(missing)}")

    # One shuf per class on a stream made from the seed. With --every-unit, one shuf per unit first
    # takes a line of each unit, and the class shuf draws the rest from the lines left.
    work = ROOT / WORK / "draw"
    work.mkdir(parents=True, exist_ok=True)
    drawn = []
    for name in CLASSES:
        wanted = counts[name]
        lines = pool[name]
        if not wanted:
            continue
        if args.every_unit:
            for unit in sorted({c[4]["unit"] for c in lines}):
                own = [c for c in lines if c[4]["unit"] == unit]
                drawn += [own[index] for index in shuf(work, args.seed, f"{name}.{unit}", len(own), 1)]
                wanted -= 1
            lines = [c for c in lines if c not in drawn]
        if wanted < 0 or len(lines) < wanted:
            sys.exit(f"draw: {len(lines)} {name} lines to draw from, {wanted} wanted")
        drawn += [lines[index] for index in shuf(work, args.seed, name, len(lines), wanted)]

    # One fault per line, chosen by a hash of seed, file and line
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for offset, (file, number, text, found, unit) in enumerate(drawn):
        digest = hashlib.sha256(f"{args.seed}:{file}:{number}".encode()).hexdigest()
        new_rows.append([f"m{next_id + offset:03d}", unit["unit"], unit["class"], file, str(number),
                         text, found[int(digest, 16) % len(found)], args.test or unit["test"], "enabled"])

    table_path.parent.mkdir(parents=True, exist_ok=True)
    start = "" if table_path.exists() else TABLE_NOTE + "\n" + "\t".join(COLUMNS) + "\n"
    with open(table_path, "a") as handle:
        handle.write(start + "".join("\t".join(row) + "\n" for row in new_rows))
    for row in new_rows:
        print("\t".join(row))
    print(f"draw: {len(new_rows)} rows added to {args.table}")


# Run
def shell(command, cwd, log, limit=None):
    """Run command with its output in log; return the exit status, or None past the wall-clock limit."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    top_level = {"build", ".git"}
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: top_level & set(names) if Path(folder) == ROOT else ())


def test_sources(copy, test):
    """The test's top and source files as make sees them, or None for a test without sources."""
    query = subprocess.run(["make", "-s", "--no-print-directory", f"mutants-files-{test}"], cwd=copy,
                           capture_output=True, text=True)
    top, _, files = query.stdout.strip().partition(";")
    return [top] + files.split() if query.returncode == 0 and top and files.split() else None


def lint_command(copy, sources, file):
    """Verilator elaboration of the test's sources, or of the mutated module alone."""
    command = [VERILATOR, "--lint-only", "--timing", "-Wno-fatal"]
    if sources:
        return command + ["--top-module"] + sources
    packages = ["rtl/lm_pkg.sv"] + sorted(str(p.relative_to(copy)) for p in (copy / "rtl").glob("*_pkg.sv")
                                          if p.name != "lm_pkg.sv")
    stem = Path(file).stem
    if stem.endswith("_pkg"):
        return command + packages
    return command + packages + [file, "-y", "rtl", "--top-module", stem]


def make_test(copy, test, log):
    # The copy builds in its own build folder, whatever BUILD the calling make passed down
    command = ["make", "--no-print-directory", f"test-{test}", "BUILD=build"]
    venv = ROOT / "build/venv/bin/python"
    if venv.exists():
        command.append(f"PYTHON={venv}")
    status = shell(command, copy, log, ROW_LIMIT)
    folder = copy / "build/test" / test
    result = (folder / "result").read_text().strip() if (folder / "result").exists() else ""
    exit_code = (folder / "exit_code").read_text().strip() if (folder / "exit_code").exists() else ""
    if status is None or exit_code == "124":
        return "time-out", f"wall-clock limit, exit {exit_code or 'none'}"
    if result == "PASS":
        return "passed", ""
    # A signal ends no test on purpose, so a crash of the simulator or the harness is no kill
    if exit_code.isdigit() and int(exit_code) > 128:
        return "crashed", f"exit {exit_code}"
    if result == "FAIL":
        return "failed", f"exit {exit_code}"
    return "no result", f"make exit {status}"


def make_top(copy, log, args):
    """Build the harness from the copy and run the top-level tests, which stop at the first failure."""
    chosen = [f"MUTANT_TOP_TESTS={' '.join(args.top_tests)}"] if args.top_tests else []
    query = subprocess.run(["make", "-s", "--no-print-directory", "mutants-top-tests", "BUILD=build"] + chosen,
                           cwd=copy,
                           capture_output=True, text=True)
    tests = query.stdout.split()
    if query.returncode != 0 or not tests:
        return "no result", "no top-level tests listed"
    command = ["make", "--no-print-directory", "mutants-top-run", "BUILD=build",
               f"MUTANT_BUILD_JOBS={args.build_jobs}", f"MUTANT_TEST_JOBS={args.test_jobs}"] + chosen
    venv = ROOT / "build/venv/bin/python"
    if venv.exists():
        command.append(f"PYTHON={venv}")
    status = shell(command, copy, log, TOP_LIMIT)
    if status is None:
        return "time-out", "wall-clock limit of the top-level run"

    outcomes = {}
    for test in tests:
        folder = copy / "build/test" / test
        result = (folder / "result").read_text().strip() if (folder / "result").exists() else ""
        exit_code = (folder / "exit_code").read_text().strip() if (folder / "exit_code").exists() else ""
        if result == "PASS":
            outcomes[test] = "passed"
        elif exit_code == "124":
            outcomes[test] = "time-out"
        elif exit_code.isdigit() and int(exit_code) > 128:
            outcomes[test] = "crashed"
        elif result == "FAIL":
            outcomes[test] = "failed"
    failed = [test for test in tests if outcomes.get(test) == "failed"]
    if failed:
        return "failed", f"{' '.join(failed)} failed"
    for outcome in ("crashed", "time-out"):
        hit = [test for test in tests if outcomes.get(test) == outcome]
        if hit:
            return outcome, " ".join(hit)
    if all(outcomes.get(test) == "passed" for test in tests):
        return "passed", f"{len(tests)} top-level tests"
    return "no result", f"make exit {status}, see {log.name}"


def run_baseline(copy, test, args):
    """Run the unmutated test, and keep its sources for the build check if they elaborate."""
    if test == TOP:
        outcome, detail = make_top(copy, copy / "make-top.log", args)
        return test, outcome, detail, None
    sources = test_sources(copy, test)
    if sources and shell(lint_command(copy, sources, ""), copy, copy / f"lint-{test}.log") != 0:
        sources = None
    outcome, detail = make_test(copy, test, copy / f"make-{test}.log")
    return test, outcome, detail, sources


def run_row(row, baseline, args):
    copy = ROOT / args.work / row["id"]
    copy_repository(copy)
    path = copy / row["file"]
    if not path.exists():
        return "line gone", "file missing"
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        return "line gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    moved = "" if index + 1 == int(row["line"]) else f"found on line {index + 1}"

    # Build check first, so a build error is never taken for a kill
    lint = lint_command(copy, baseline[row["test"]][3], row["file"])
    if shell(lint, copy, copy / "mutant-lint.log") != 0:
        return "does not build", "see mutant-lint.log"

    if row["test"] == TOP:
        outcome, detail = make_top(copy, copy / "mutant-make.log", args)
    else:
        outcome, detail = make_test(copy, row["test"], copy / "mutant-make.log")
    outcome = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    return outcome, ", ".join(part for part in (detail, moved) if part)


def run(args):
    table_path = ROOT / args.table
    if not table_path.exists():
        sys.exit(f"run: no table {args.table}")
    rows = read_table(table_path)
    units = {unit["unit"]: unit for unit in read_units(ROOT / args.units_file)}
    waived = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived) > 2:
        sys.exit(f"run: {len(waived)} rows waived, at most 2 allowed: {' '.join(waived)}")
    # A row against the top-level tests may stay a known survivor, with its reason
    for row in rows:
        survivor = row["test"] == TOP and re.match(r"survived: \S", row["status"])
        if not survivor and not re.match(r"(enabled$|(waived|equivalent|removed): \S)", row["status"]):
            sys.exit(f"run: row {row['id']} has status '{row['status']}'")
    unknown = set(args.ids or []) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"run: no rows {' '.join(sorted(unknown))} in {args.table}")

    # Rows to run: those named, else those of the units enabled in CI. Rows against the top-level
    # tests run only when named or with --top.
    if args.ids or args.units:
        chosen = [row for row in rows if row["id"] in (args.ids or []) or
                  (row["unit"] in (args.units or []) and (args.top or row["test"] != TOP))]
    elif args.top:
        chosen = [row for row in rows if row["test"] == TOP]
    else:
        chosen = [row for row in rows if units.get(row["unit"], {}).get("ci") == "yes" and row["test"] != TOP]
    chosen = [row for row in chosen if not row["status"].startswith("removed")]
    if not chosen:
        sys.exit("run: no rows selected")

    work = ROOT / args.work
    work.mkdir(parents=True, exist_ok=True)
    base = work / "base"
    copy_repository(base)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tests = sorted({row["test"] for row in chosen})
        baseline = {result[0]: result for result in pool.map(lambda t: run_baseline(base, t, args), tests)}
        good = [row for row in chosen if baseline[row["test"]][1] == "passed"]
        results = dict(zip([row["id"] for row in good], pool.map(lambda r: run_row(r, baseline, args), good)))
    for row in chosen:
        if row["id"] not in results:
            results[row["id"]] = ("baseline fails", f"unmutated {row['test']}: {baseline[row['test']][1]}")

    # Summary
    failing = 0
    lines = ["\t".join(["id", "unit", "test", "outcome", "status", "note"])]
    for row in chosen:
        outcome, note = results[row["id"]]
        bad = outcome not in ("killed", "survived", "line gone", "does not build")
        bad |= outcome == "survived" and not row["status"].startswith(("waived", "equivalent", "survived"))
        failing += bad
        lines.append("\t".join([row["id"], row["unit"], row["test"], outcome, row["status"], note]))
    (work / "summary.tsv").write_text("\n".join(lines) + "\n")
    widths = [max(len(line.split("\t")[column]) for line in lines) for column in range(5)]
    for line in lines:
        cells = line.split("\t")
        print("  ".join(cell.ljust(width) for cell, width in zip(cells, widths)) + "  " + cells[5])
    killed = sum(results[row["id"]][0] == "killed" for row in chosen)
    print(f"mutants: {killed} killed of {len(chosen)}, {failing} failing, summary in {args.work}/summary.tsv")
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--units-file", default=UNITS)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, help="rows to add, half control and half datapath")
    draw_parser.add_argument("--class-count", nargs=2, action="append", metavar=("CLASS", "COUNT"),
                             help="rows to add in one class, instead of --count")
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--exclude", action="append", help="skip files matching this pattern")
    draw_parser.add_argument("--every-unit", action="store_true", help="at least one row in every unit")
    draw_parser.add_argument("--test", help="test of the new rows, instead of each unit's own")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--ids", nargs="+")
    run_parser.add_argument("--units", nargs="+")
    run_parser.add_argument("--work", default=WORK, help="folder of the copies and the summary")
    run_parser.add_argument("--top", action="store_true", help="the rows against the top-level tests")
    run_parser.add_argument("--build-jobs", type=int, default=0, help="compile jobs of each harness build")
    run_parser.add_argument("--test-jobs", type=int, default=2, help="top-level tests run at once per row")
    run_parser.add_argument("--top-tests", nargs="+", help="top-level tests to run, instead of the make list")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
