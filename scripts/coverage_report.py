#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover-point coverage of the RTL
# ============================================================================

import argparse
import re
import subprocess
import sys
from itertools import groupby
from pathlib import Path

failures = []


def fail(text):
    failures.append(text)
    print(f"FAIL  {text}")


def read(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        fail(f"{path} missing")
        return ""


def title(text):
    print(f"\n{'=' * 78}\n{text}\n{'=' * 78}")


def ranges(numbers):
    runs = [[n for _, n in run] for _, run in groupby(enumerate(sorted(numbers)), lambda p: p[1] - p[0])]
    return ",".join(f"{run[0]}" if len(run) == 1 else f"{run[0]}-{run[-1]}" for run in runs)


def row(name, lines, line_hits, branches, branch_hits):
    line_percent = 100.0 * line_hits / lines if lines else 100.0
    branch_percent = 100.0 * branch_hits / branches if branches else 100.0
    print(f"{name:<34} {lines:>6} {line_hits:>6} {line_percent:>6.1f}%"
          f" {branches:>7} {branch_hits:>6} {branch_percent:>6.1f}%")
    return line_percent, branch_percent


def verilator_coverage(*options):
    try:
        subprocess.run(["verilator_coverage", *options], capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        message = getattr(error, "stderr", "") or str(error)
        fail(f"verilator_coverage {options[0]}: {message.splitlines()[0]}")
        print("coverage: FAIL")
        sys.exit(1)


parser = argparse.ArgumentParser(description="Merge the coverage files of a run and report on the RTL.")
parser.add_argument("cov_dir", type=Path, help="folder with dat/, the run logs and the start stamp")
parser.add_argument("--unit-tests", default="", help="unit test targets, each must leave data")
parser.add_argument("--exclusions", type=Path, default=Path("dv/coverage/exclusions.txt"))
parser.add_argument("--cover-map", type=Path, default=Path("dv/coverage/cover_points.txt"))
parser.add_argument("--min", type=float, default=90.0, help="least line and branch percentage")
parser.add_argument("--rtl-list", type=Path, default=Path("rtl/tmu.f"), help="file list of the measured RTL")
parser.add_argument("--plan", type=Path, default=Path("doc/verification.rst"), help="plan with the cover points")
parser.add_argument("--cases", type=Path, default=Path("dv/tests/cases"), help="folder of the top-level cases")
parser.add_argument("--known", type=Path, default=Path("dv/tests/known_issues.txt"), help="known issues")
parser.add_argument("--runs", default="unit top reps", help="run logs, each must end in 'exit 0'")
parser.add_argument("--cover-sources", default="rtl/",
                    help="path prefixes of the files whose cover statements count")
args = parser.parse_args()
PLAN, CASES, KNOWN = args.plan, args.cases, args.known

# ----------------------------------------------------------------------------
# Test runs and coverage files
# ----------------------------------------------------------------------------
title("Test runs")
for run in args.runs.split():
    log = args.cov_dir / f"{run}.log"
    text = read(log).splitlines() or [""]
    status = text[-1][5:] if re.fullmatch(r"exit \d+", text[-1]) else None
    if status == "0":
        print(f"PASS  {run} tests ran")
        continue
    reason = "timed out" if status == "124" else f"exit {status}" if status else "no exit status at the end"
    fail(f"{run} tests: {reason}, see {log}")
    for line in text:
        if line.startswith("FAIL ") or re.match(r"make(\[\d+\])?: \*\*\* ", line):
            print(f"      {line.strip()}")

dats = sorted((args.cov_dir / "dat").glob("*/*.dat"))
names = {dat.stem for dat in dats}
for test in args.unit_tests.split():
    if not any(name == test or name.startswith(test + "-") for name in names):
        fail(f"no coverage data from unit test {test}")
cases = {path.stem for path in CASES.glob("*.case")}
known = {line.split()[0] for line in read(KNOWN).splitlines() if line.split() and line[0] != "#"}
if not cases:
    fail(f"no cases in {CASES}")
for case in sorted(cases - names - known):
    fail(f"no coverage data from case {case}")
for case in sorted((cases & known) - names):
    print(f"NOTE  no coverage data from case {case}, a listed known issue")
if not dats:
    fail("no coverage files")
    print("coverage: FAIL")
    sys.exit(1)

# ----------------------------------------------------------------------------
# Merged counts
# ----------------------------------------------------------------------------
merged = args.cov_dir / "merged.dat"
verilator_coverage("--write", str(merged), *map(str, dats))
verilator_coverage("--annotate", str(args.cov_dir / "annotated"), "--annotate-min", "1", str(merged))

# Lines come from lcov, but branches from the merged points. lcov repeats a
# branch on every line of its body, and lists it only on a line that carries
# two points, which depends on how many hierarchies compiled the module.
lines = {}
for kind in ("line", "branch"):
    info = args.cov_dir / f"{kind}.info"
    verilator_coverage("--filter-type", kind, "--write-info", str(info), str(merged))
    for record in info.read_text().splitlines():
        if record.startswith("SF:"):
            source = lines.setdefault(record[3:], {})
        elif record.startswith("DA:"):
            number, count = map(int, record[3:].split(","))
            source[number] = max(source.get(number, 0), count)

branches, covers = {}, {}
for number, record in enumerate(merged.read_text(errors="replace").splitlines(), 1):
    try:
        keys, count = re.fullmatch(r"C '(.*)' (\d+)", record).groups()
        point = dict(item.split("\x02") for item in keys.split("\x01")[1:])
        if point["t"] == "branch" or point["t"] == "line" and point["o"] in ("case", "if", "elsif", "else"):
            key = (point["f"], int(point["l"]), point["o"])
            branches[key] = branches.get(key, 0) + int(count)
        elif point["t"] == "user" and point["f"].startswith(tuple(args.cover_sources.split())):
            module = point["page"].split("/")[1].split("__")[0]
            key = module + "." + point["o"]
            covers[key] = covers.get(key, 0) + int(count)

            # A per-instance build keeps each generate index, for example
            # tmu_ps_fetch.g_cover[2].c_loop
            scope = point.get("h", "").rsplit(".", 1)[-1]
            if re.search(r"__BRA__\d+__KET__", scope):
                scope = scope.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
                key = module + "." + scope
                covers[key] = covers.get(key, 0) + int(count)
    except (AttributeError, ValueError, KeyError, IndexError):
        if record.strip() and not record.startswith("#"):
            fail(f"{merged}:{number}: line not understood")

# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
title("Exclusions")
rtl = sorted({line.strip() for line in read(args.rtl_list).splitlines()
              if line.strip().endswith(".sv") and not line.startswith(("+", "-", "#", "//"))})
if not rtl:
    fail(f"{args.rtl_list}: no RTL sources")
whole, excluded = set(), {name: set() for name in rtl}
for number, entry in enumerate(read(args.exclusions).splitlines(), 1):
    if not entry.strip() or entry.startswith("#"):
        continue
    where = f"{args.exclusions}:{number}"
    match = re.fullmatch(r"(\S+)\s+(\*|/.+?/(?:\.\./.+?/)?)(\s+.*)?", entry.strip())
    if not match or len((match.group(3) or "").split()) < 3 or match.group(1) not in rtl:
        fail(f"{where}: exclusion not understood, not of an RTL source or without a reason")
        continue
    name, selector, reason = match.group(1), match.group(2), match.group(3).strip()
    if selector == "*":
        whole.add(name)
        print(f"EXCL  {name} whole file: {reason}")
        continue
    selected, start = set(), None
    first, _, last = selector[1:-1].partition("/../")
    for line_number, text in enumerate(read(Path(name)).splitlines(), 1):
        start = line_number if start is None and re.search(first, text) else start
        if start is not None and re.search(last or first, text):
            selected, start = selected | set(range(start, line_number + 1)), None
    selected &= set(lines.get(name, {})) | {line for file, line, _ in branches if file == name}
    if start is not None or not selected:
        fail(f"{where}: {selector} selects no coverage point of {name}, or has no end")
        continue
    excluded[name] |= selected
    print(f"EXCL  {name}:{ranges(selected)}: {reason}")

# ----------------------------------------------------------------------------
# Line and branch coverage
# ----------------------------------------------------------------------------
title("Line and branch coverage")
header = f"{'File':<34} {'Lines':>6} {'Hit':>6} {'Line%':>7} {'Branch':>7} {'Hit':>6} {'Br%':>7}"
print(f"{header}\n{'-' * len(header)}")
totals, missed = [0, 0, 0, 0], {}
for name in rtl:
    file_lines = {n: c for n, c in lines.get(name, {}).items() if n not in excluded[name]}
    file_branches = {(n, o): c for (f, n, o), c in branches.items() if f == name and n not in excluded[name]}
    if name in whole or not file_lines:
        print(f"{name:<34} {'excluded' if name in whole else 'no data':>8}")
        if name not in whole:
            fail(f"{name}: no coverage points and no exclusion")
        continue
    counts = [len(file_lines), sum(1 for c in file_lines.values() if c),
              len(file_branches), sum(1 for c in file_branches.values() if c)]
    totals = [total + count for total, count in zip(totals, counts)]
    row(name, *counts)
    missed[name] = ([n for n, c in file_lines.items() if not c],
                    [f"{n}:{o}" for (n, o), c in sorted(file_branches.items()) if not c])
print("-" * len(header))
line_total, branch_total = row("Total", *totals)

title(f"Uncovered lines and branches, marked with % in {args.cov_dir / 'annotated'}")
for name, (missed_lines, missed_branches) in missed.items():
    if missed_lines or missed_branches:
        print(f"{name}\n    lines    {ranges(missed_lines)}\n    branches {' '.join(missed_branches)}")

# ----------------------------------------------------------------------------
# Cover points of the verification plan
# ----------------------------------------------------------------------------
title("Cover points of the verification plan")
section = re.search(r"^(?:[\d.]+\s+)?Cover Points\n([=\-~^])\1+\n(.*?)(?=^\S[^\n]*\n\1{3,}\n|\Z)",
                    read(PLAN), re.M | re.S)
cells = re.findall(r"^\s*\* - (.*?)(?=^\s*- )", section.group(2), re.M | re.S) if section else []
plan = [" ".join(cell.split()) for cell in cells[1:]]
if not plan:
    fail(f"{PLAN}: no cover points in section 'Cover Points'")

cover_map, point = {}, None
for number, entry in enumerate(read(args.cover_map).splitlines(), 1):
    word, _, rest = ("" if entry.startswith("#") else entry.split(" #")[0]).strip().partition(" ")
    rest = " ".join(rest.split())
    if word == "point" and rest not in cover_map:
        point, cover_map[rest] = rest, []
    elif point and (word == "cover" and re.fullmatch(r"\w+(\.\w+\[\d+\])*\.\w+", rest)
                    or word == "line" and re.fullmatch(r"\S+ /.+/", rest)
                    or word == "none" and len(rest.split()) >= 3):
        cover_map[point].append((word, rest))
    elif word:
        fail(f"{args.cover_map}:{number}: '{entry.strip()}' not understood or given twice")

for stale in sorted(set(cover_map) - set(plan)):
    fail(f"cover-point map names '{stale}', which the plan does not list")
for point in plan:
    problems, evidence = [] if cover_map.get(point) else ["no coverage mechanism"], []
    for word, value in cover_map.get(point, []):
        where, count = value, covers.get(value)
        if word == "none":
            problems.append(f"no coverage mechanism ({value})")
            continue
        if word == "line":
            name, pattern = value.split(" ", 1)
            text = read(Path(name)).splitlines()
            found = [n for n, line in enumerate(text, 1) if re.search(pattern[1:-1], line)]
            if len(found) != 1:
                problems.append(f"{pattern} matches {len(found)} lines of {name}")
                continue
            where, count = f"{Path(name).name}:{found[0]}", lines.get(name, {}).get(found[0])
        if count:
            evidence.append(f"{where}={count}")
        else:
            problems.append(f"{where} " + ("not hit" if count == 0 else "has no coverage data"))
    if problems:
        fail(f"cover point '{point}': " + "; ".join(problems))
    else:
        print(f"PASS  cover point '{point}': " + ", ".join(evidence))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# Line numbers hold only for the sources that the runs compiled
print()
stamp = args.cov_dir / "started"
mapped = {value.split()[0] for entries in cover_map.values() for word, value in entries if word == "line"}
if not stamp.is_file():
    fail(f"start stamp {stamp} missing")
for name in rtl + sorted(mapped) if stamp.is_file() else []:
    if Path(name).is_file() and Path(name).stat().st_mtime > stamp.stat().st_mtime:
        fail(f"{name} changed after the coverage runs started")
if totals[0] == 0 or line_total < args.min or branch_total < args.min:
    fail(f"line coverage {line_total:.1f}% or branch coverage {branch_total:.1f}% below {args.min:g}%")
print(f"line coverage {line_total:.1f}%, branch coverage {branch_total:.1f}%, {len(failures)} failures")
print("coverage: " + ("FAIL" if failures else "PASS"))
sys.exit(1 if failures else 0)
