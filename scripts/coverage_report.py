#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover-point coverage of the RTL
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
UNCOVERED_AREAS = 20


class Report:
    def __init__(self):
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print(f"FAIL  {text}")


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def ranges(numbers):
    """Compact form of a set of line numbers, e.g. 12-15,40."""
    out = []
    start = previous = None
    for number in sorted(numbers):
        if start is None:
            start = previous = number
        elif number == previous + 1:
            previous = number
        else:
            out.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = number
    if start is not None:
        out.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(out)


def blocks(numbers):
    """Contiguous runs of line numbers as (first, last) pairs."""
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return [tuple(block) for block in out]


def parse_span(text):
    lines = set()
    for item in text.split(","):
        item = item.strip()
        if not item:
            continue
        if "-" in item:
            first, last = item.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(item))
    return lines


def source_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return os.path.normpath(name)


def shown(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Test runs and coverage files
# ----------------------------------------------------------------------------
MAKE_ERROR = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*:\d+: )?([^\]]+)\] Error")


def check_runs(runs, report):
    for run in runs:
        parts = run.split(":", 2)
        if len(parts) != 3:
            report.fail(f"run '{run}' is not LABEL:RC:LOG")
            continue
        label, code, log = parts
        log_path = ROOT / log
        if not log_path.exists():
            report.fail(f"{label}: log {log} missing")
            continue
        if code == "0":
            print(f"PASS  {label} tests ran")
            continue
        reason = "timed out" if code == "124" else f"exit code {code}"
        report.fail(f"{label} tests: {reason}, see {log}")
        for line in log_path.read_text(errors="replace").splitlines():
            match = MAKE_ERROR.match(line)
            if match:
                print(f"      failed target {match.group(1)}")
            elif line.startswith("FAIL "):
                print(f"      {line.strip()}")


def read_known(path):
    known = set()
    if path is not None and path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                known.add(words[0])
    return known


def collect_dat_files(dat_dir, unit_tests, case_dir, known, report):
    unit_dats = sorted((dat_dir / "unit").glob("*.dat"))
    top_dats = sorted((dat_dir / "top").glob("*.dat"))
    unit_names = [path.stem for path in unit_dats]
    for test in unit_tests:
        if not any(name == test or name.startswith(test + "-") for name in unit_names):
            report.fail(f"no coverage data from unit test {test}")
    if case_dir is not None:
        cases = sorted(path.stem for path in case_dir.glob("*.case"))
        if not cases:
            report.fail(f"no cases found in {case_dir}")
        top_names = {path.stem for path in top_dats}
        for case in cases:
            if case in top_names:
                continue
            if case in known:
                print(f"NOTE  no coverage data from case {case}, a listed known issue")
            else:
                report.fail(f"no coverage data from case {case}")
    print(f"coverage files: {len(unit_dats)} unit, {len(top_dats)} top level")
    return unit_dats + top_dats


def merge(tool, dat_files, out_dir, report):
    merged = out_dir / "merged.dat"
    info = out_dir / "merged.info"
    for target in (merged, info):
        if target.exists():
            target.unlink()
    commands = [
        [tool, "--write", str(merged)] + [str(path) for path in dat_files],
        [tool, "--write-info", str(info), str(merged)],
    ]
    for command in commands:
        try:
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        except FileNotFoundError:
            report.fail(f"{tool} not found")
            return None
        if result.returncode != 0:
            text = (result.stdout + result.stderr).strip().splitlines()
            report.fail(f"{' '.join(command[:2])} failed: {text[-1] if text else result.returncode}")
            return None
    if not merged.exists():
        report.fail(f"{merged} not written")
        return None
    return merged


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path, report):
    """Points of the merged file as dictionaries with their counts."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            report.fail(f"{path.name}:{number}: line not understood")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                report.fail(f"{path.name}:{number}: field '{item}' not understood")
                break
            key, value = item.split("\x02", 1)
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            report.fail(f"{path.name}:{number}: point without file, line or type")
            continue
        fields["count"] = int(match.group(2))
        fields["file"] = source_path(fields["f"])
        fields["line"] = int(fields["l"])
        points.append(fields)
    return points


class FileCoverage:
    def __init__(self, name):
        self.name = name
        self.line_hits = {}
        self.branches = {}
        self.excluded_lines = set()

    def add_line(self, number, count):
        self.line_hits[number] = self.line_hits.get(number, 0) + count

    def add_branch(self, key, count):
        self.branches[key] = self.branches.get(key, 0) + count

    def lines(self):
        return {n: c for n, c in self.line_hits.items() if n not in self.excluded_lines}

    def branch_points(self):
        return {k: c for k, c in self.branches.items() if k[0] not in self.excluded_lines}


DECISION_ARMS = ("case", "if", "elsif", "else")


def build_files(points, modules):
    files = {}
    users = {}
    for point in points:
        name = point["file"]
        kind = point["t"]
        if kind == "user":
            page = point.get("page", "")
            module = page.split("/", 1)[1] if "/" in page else "?"
            if module.split("__")[0] in modules:
                module = module.split("__")[0]
            key = (f"{module}.{point.get('o', '?')}", name, point["line"])
            users[key] = users.get(key, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        cover = files.setdefault(name, FileCoverage(name))
        span = point.get("S")
        if span:
            for number in parse_span(span):
                cover.add_line(number, point["count"])
        elif kind == "line":
            cover.add_line(point["line"], point["count"])
        # Verilator files case items and the arms of an if chain as line
        # points, which are decisions as much as its branch points are.
        # Columns move between parameter specializations, so a branch is known
        # by its line and kind only.
        if kind == "branch" or point.get("o", "") in DECISION_ARMS:
            key = (point["line"], point.get("o", ""))
            cover.add_branch(key, point["count"])
    return files, users


# ----------------------------------------------------------------------------
# Exclusions: <file> <lines|*|/regex/> <reason>
# ----------------------------------------------------------------------------
REGEX = r"/(?:[^/\\]|\\.)+/"
EXCLUSION = re.compile(r"^(\S+)\s+(\*|" + REGEX + r"\.\." + REGEX + r"|" + REGEX
                       + r"|\d+(?:-\d+)?(?:,\d+(?:-\d+)?)*)\s*(.*)$")
MIN_REASON_WORDS = 3


def select_blocks(text, first, last):
    """Lines from each match of first to the next match of last."""
    selected = set()
    start = None
    for number, source in enumerate(text, 1):
        if start is None:
            if first.search(source):
                start = number
        elif last.search(source):
            selected.update(range(start, number + 1))
            start = None
    return None if start is not None else selected


def apply_exclusions(path, files, rtl_files, report):
    whole = set()
    if not path.exists():
        report.fail(f"exclusion file {path} missing")
        return whole
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{shown(path)}:{number}"
        match = EXCLUSION.match(line)
        if not match:
            report.fail(f"{where}: exclusion not understood")
            continue
        name, selector, reason = match.groups()
        if len(reason.split()) < MIN_REASON_WORDS:
            report.fail(f"{where}: exclusion without a reason")
            continue
        if name not in rtl_files:
            report.fail(f"{where}: {name} is not an RTL source")
            continue
        if selector == "*":
            whole.add(name)
            print(f"EXCL  {name} whole file: {reason}")
            continue
        cover = files.get(name)
        if cover is None:
            report.fail(f"{where}: {name} has no coverage points to exclude")
            continue
        text = (ROOT / name).read_text(errors="replace").splitlines()
        if selector.startswith("/") and "/../" in selector:
            first, last = selector[1:-1].split("/../", 1)
            selected = select_blocks(text, re.compile(first), re.compile(last))
            if selected is None:
                report.fail(f"{where}: {selector} has a start without an end in {name}")
                continue
        elif selector.startswith("/"):
            pattern = re.compile(selector[1:-1])
            selected = {n for n, source in enumerate(text, 1) if pattern.search(source)}
        else:
            selected = parse_span(selector)
        selected &= set(cover.line_hits) | {key[0] for key in cover.branches}
        if not selected:
            report.fail(f"{where}: {selector} selects no coverage point in {name}")
            continue
        cover.excluded_lines |= selected
        print(f"EXCL  {name}:{ranges(selected)}: {reason}")
    return whole


# ----------------------------------------------------------------------------
# Cover points of the verification plan
# ----------------------------------------------------------------------------
HEADING_CHARS = "=-~^\"'`#*+"


def plan_cover_points(path, title, report):
    if not path.exists():
        report.fail(f"plan {path} missing")
        return []
    text = path.read_text().splitlines()
    start = None
    level = None
    for index in range(len(text) - 1):
        heading = re.sub(r"^\d+(\.\d+)*\.?\s+", "", text[index].strip())
        underline = text[index + 1].strip()
        if heading == title and underline and set(underline) <= set(HEADING_CHARS) \
                and len(set(underline)) == 1:
            start, level = index + 2, underline[0]
            break
    if start is None:
        report.fail(f"{path.name}: section '{title}' not found")
        return []
    end = len(text)
    for index in range(start, len(text) - 1):
        underline = text[index + 1].strip()
        if text[index].strip() and underline and set(underline) == {level} \
                and len(underline) >= len(text[index].strip()) - 1:
            end = index
            break
    section = text[start:end]

    rows = []
    in_table = False
    header_rows = 0
    for line in section:
        stripped = line.strip()
        if stripped.startswith(".. list-table::"):
            in_table = True
            continue
        if not in_table:
            continue
        if stripped.startswith(":header-rows:"):
            header_rows = int(stripped.split(":", 2)[2])
            continue
        if stripped.startswith(":"):
            continue
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows:
            rows[-1][-1] += " " + stripped
        elif stripped and not rows:
            report.fail(f"{path.name}: line '{stripped}' of the cover-point table not understood")
    rows = rows[header_rows:]
    if not rows:
        report.fail(f"{path.name}: no cover points in section '{title}'")
    return [" ".join(row[0].split()) for row in rows]


def read_cover_map(path, report):
    entries = {}
    if not path.exists():
        report.fail(f"cover-point map {path} missing")
        return entries
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split(" #", 1)[0].strip() if not raw.lstrip().startswith("#") else ""
        if not line:
            continue
        where = f"{shown(path)}:{number}"
        word, _, rest = line.partition(" ")
        rest = rest.strip()
        if word == "point":
            current = " ".join(rest.split())
            if current in entries:
                report.fail(f"{where}: point '{current}' given twice")
            entries[current] = []
        elif current is None:
            report.fail(f"{where}: mechanism before any point")
        elif word == "cover" and re.fullmatch(r"\w+\.\w+", rest):
            entries[current].append(("cover", rest, where))
        elif word == "line":
            match = re.fullmatch(r"(\S+)\s+/(.+)/", rest)
            if not match:
                report.fail(f"{where}: line mechanism not understood")
                continue
            entries[current].append(("line", match.groups(), where))
        elif word == "none" and len(rest.split()) >= MIN_REASON_WORDS:
            entries[current].append(("none", rest, where))
        else:
            report.fail(f"{where}: '{line}' not understood")
    return entries


def rtl_cover_names(rtl_files):
    """module.name of every TMU_COVER statement in the RTL sources."""
    names = set()
    for name in rtl_files:
        text = (ROOT / name).read_text(errors="replace")
        module = re.search(r"^\s*module\s+(\w+)", text, re.M)
        if module:
            for cover in re.finditer(r"`TMU_COVER\(\s*(\w+)", text):
                names.add(f"{module.group(1)}.{cover.group(1)}")
    return names


def mapped_sources(path):
    """Files named by line mechanisms of the cover-point map."""
    if not path.exists():
        return []
    names = re.findall(r"^line\s+(\S+)", path.read_text(), re.M)
    return sorted(set(names))


def check_cover_points(plan_points, cover_map, files, users, rtl_covers, report):
    by_name = {}
    for (name, _, _), count in users.items():
        by_name[name] = by_name.get(name, 0) + count

    for stale in sorted(set(cover_map) - set(plan_points)):
        report.fail(f"cover-point map names '{stale}', which the plan does not list")

    for point in plan_points:
        mechanisms = cover_map.get(point)
        if mechanisms is None:
            report.fail(f"cover point '{point}': not mapped to any coverage")
            continue
        if not mechanisms:
            report.fail(f"cover point '{point}': no coverage mechanism")
            continue
        absent = []
        problems = []
        evidence = []
        for kind, value, where in mechanisms:
            if kind == "none":
                problems.append(f"no coverage mechanism ({value})")
            elif kind == "cover":
                if value not in by_name:
                    if value in rtl_covers:
                        problems.append(f"{value} is in the RTL but in no coverage data")
                    else:
                        absent.append(value)
                elif by_name[value] == 0:
                    problems.append(f"{value} not hit")
                else:
                    evidence.append(f"{value}={by_name[value]}")
            else:
                name, pattern = value
                source = ROOT / name
                if not source.exists():
                    problems.append(f"{name} missing ({where})")
                    continue
                regex = re.compile(pattern)
                matches = [n for n, text in enumerate(source.read_text().splitlines(), 1)
                           if regex.search(text)]
                if len(matches) != 1:
                    problems.append(f"/{pattern}/ matches {len(matches)} lines of {name} ({where})")
                    continue
                cover = files.get(name)
                count = cover.line_hits.get(matches[0]) if cover else None
                if count is None:
                    problems.append(f"{name}:{matches[0]} has no coverage point")
                elif count == 0:
                    problems.append(f"{name}:{matches[0]} not hit")
                else:
                    evidence.append(f"{Path(name).name}:{matches[0]}={count}")
        if absent:
            problems.insert(0, "no coverage mechanism, TMU_COVER not in the RTL: "
                            + ", ".join(absent))
        if problems:
            report.fail(f"cover point '{point}': " + "; ".join(problems))
        else:
            print(f"PASS  cover point '{point}': " + ", ".join(evidence))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Merge coverage files and report on the RTL.")
    parser.add_argument("--dat-dir", required=True, help="folder with unit/ and top/ .dat files")
    parser.add_argument("--out", required=True, help="folder for the merged files")
    parser.add_argument("--run", action="append", default=[],
                        help="LABEL:RC:LOG of a test run that produced coverage")
    parser.add_argument("--unit-tests", default="", help="unit test targets, each needs data")
    parser.add_argument("--cases", default=None, help="case folder, each case needs data")
    parser.add_argument("--known", default=None,
                        help="known issues, a case listed there may leave no data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-map", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--section", default="Cover Points")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--started", default=None,
                        help="file touched when the runs started, sources must be older")
    parser.add_argument("--min", type=float, default=90.0, help="least total percentage")
    parser.add_argument("--tool", default=os.environ.get("VERILATOR_COVERAGE",
                                                         "verilator_coverage"))
    args = parser.parse_args()
    report = Report()

    # Runs and merge
    print("=" * 78)
    print("Test runs")
    print("=" * 78)
    check_runs(args.run, report)
    dat_dir = (ROOT / args.dat_dir).resolve()
    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    case_dir = (ROOT / args.cases).resolve() if args.cases else None
    known = read_known((ROOT / args.known).resolve() if args.known else None)
    dat_files = collect_dat_files(dat_dir, args.unit_tests.split(), case_dir, known, report)
    if not dat_files:
        report.fail("no coverage files to merge")
        print("coverage: FAIL")
        return 1
    merged = merge(args.tool, dat_files, out_dir, report)
    if merged is None:
        print("coverage: FAIL")
        return 1
    rtl_files = sorted(str(path.relative_to(ROOT))
                       for path in (ROOT / args.rtl).rglob("*.sv"))
    if not rtl_files:
        report.fail(f"no RTL sources under {args.rtl}")
    modules = set()
    for name in rtl_files:
        modules.update(re.findall(r"^\s*module\s+(\w+)", (ROOT / name).read_text(), re.M))

    # Line numbers are only valid for the sources that were compiled
    if args.started:
        stamp = ROOT / args.started
        if not stamp.exists():
            report.fail(f"start stamp {args.started} missing")
        else:
            for name in rtl_files + mapped_sources((ROOT / args.cover_map).resolve()):
                if (ROOT / name).exists() and \
                        (ROOT / name).stat().st_mtime > stamp.stat().st_mtime:
                    report.fail(f"{name} changed after the coverage runs started")

    points = read_points(merged, report)
    files, users = build_files(points, modules)

    # Exclusions
    print()
    print("=" * 78)
    print("Exclusions")
    print("=" * 78)
    whole = apply_exclusions((ROOT / args.exclusions).resolve(), files, set(rtl_files), report)

    # Per file
    print()
    print("=" * 78)
    print("Line and branch coverage")
    print("=" * 78)
    header = f"{'File':<34} {'Lines':>6} {'Hit':>6} {'Line%':>7} {'Branch':>7} {'Hit':>6} {'Br%':>7}"
    print(header)
    print("-" * len(header))
    total_lines = total_line_hits = total_branches = total_branch_hits = 0
    uncovered = {}
    for name in rtl_files:
        cover = files.get(name)
        if name in whole:
            print(f"{name:<34} {'excluded':>6}")
            continue
        if cover is None or not cover.line_hits:
            print(f"{name:<34} {'no data':>6}")
            report.fail(f"{name}: no coverage points and no exclusion")
            continue
        lines = cover.lines()
        branches = cover.branch_points()
        line_hits = sum(1 for count in lines.values() if count)
        branch_hits = sum(1 for count in branches.values() if count)
        total_lines += len(lines)
        total_line_hits += line_hits
        total_branches += len(branches)
        total_branch_hits += branch_hits
        print(f"{name:<34} {len(lines):>6} {line_hits:>6} {percent(line_hits, len(lines)):>6.1f}%"
              f" {len(branches):>7} {branch_hits:>6} {percent(branch_hits, len(branches)):>6.1f}%")
        missed_lines = {n for n, count in lines.items() if not count}
        missed_branches = {key for key, count in branches.items() if not count}
        if missed_lines or missed_branches:
            uncovered[name] = (missed_lines, missed_branches)
    print("-" * len(header))
    line_total = percent(total_line_hits, total_lines)
    branch_total = percent(total_branch_hits, total_branches)
    print(f"{'Total':<34} {total_lines:>6} {total_line_hits:>6} {line_total:>6.1f}%"
          f" {total_branches:>7} {total_branch_hits:>6} {branch_total:>6.1f}%")

    # Uncovered lines
    print()
    print("=" * 78)
    print("Uncovered lines and branches")
    print("=" * 78)
    areas = []
    for name, (missed_lines, missed_branches) in uncovered.items():
        print(name)
        if missed_lines:
            print(f"    lines    {ranges(missed_lines)}")
        if missed_branches:
            shown_branches = " ".join(f"{line}:{kind}" for line, kind in sorted(missed_branches))
            print(f"    branches {shown_branches}")
        text = (ROOT / name).read_text(errors="replace").splitlines()
        for first, last in blocks(missed_lines | {key[0] for key in missed_branches}):
            areas.append((last - first + 1, name, first, last, text[first - 1].strip()))
    print()
    print(f"Largest uncovered areas (first {UNCOVERED_AREAS})")
    for size, name, first, last, source in sorted(areas, key=lambda a: (-a[0], a[1], a[2]))[
            :UNCOVERED_AREAS]:
        where = f"{name}:{first}" if first == last else f"{name}:{first}-{last}"
        print(f"    {where:<40} {size:>4}  {source[:60]}")

    # Cover statements and plan cover points
    print()
    print("=" * 78)
    print("Cover statements")
    print("=" * 78)
    for (name, source, line), count in sorted(users.items()):
        if source.startswith(args.rtl.rstrip("/") + "/"):
            state = "" if count else "  not hit"
            print(f"    {name:<40} {count:>10}{state}")
    print()
    print("=" * 78)
    print("Cover points of the verification plan")
    print("=" * 78)
    plan_points = plan_cover_points((ROOT / args.plan).resolve(), args.section, report)
    cover_map = read_cover_map((ROOT / args.cover_map).resolve(), report)
    check_cover_points(plan_points, cover_map, files, users, rtl_cover_names(rtl_files),
                       report)

    # Verdict
    print()
    if total_lines == 0:
        report.fail("no RTL lines in the coverage data")
    if line_total < args.min:
        report.fail(f"line coverage {line_total:.1f}% below {args.min:g}%")
    if branch_total < args.min:
        report.fail(f"branch coverage {branch_total:.1f}% below {args.min:g}%")
    print(f"line coverage {line_total:.1f}%, branch coverage {branch_total:.1f}%, "
          f"{len(report.failures)} failures")
    print("coverage: " + ("FAIL" if report.failures else "PASS"))
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
