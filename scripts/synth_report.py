#!/usr/bin/env python3
# ============================================================================
# synth_report.py : summary of synthesis and OpenSTA reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLASSES = ("clk->clk", "clk->clk_ps", "clk_ps->clk", "clk_ps->clk_ps", "in->reg", "reg->out")
TOP_PATHS = 10

RE_START = re.compile(r"^Startpoint: (\S+) \((.*)\)$")
RE_END = re.compile(r"^Endpoint: (\S+) \((.*)\)$")
RE_GROUP = re.compile(r"^Path Group: (.+)$")
RE_TYPE = re.compile(r"^Path Type: (max|min)$")
RE_CORNER = re.compile(r"^(?:Corner|Scene): (\S+)$")
RE_HEADER = re.compile(r"^\s*(?:Fanout\s+)?(?:Cap\s+)?(?:Slew\s+)?Delay\s+Time\s+Description\s*$")
RE_RULE = re.compile(r"^-+$")
RE_VALUES = re.compile(r"^\s*((?:-?(?:\d+\.?\d*|inf)\s+)+)(.*)$")
RE_PIN = re.compile(r"^[\^v] (\S+) \((\S+)\)$")
RE_SLACK = re.compile(r"^(-?\d+\.?\d*)\s+slack \((MET|VIOLATED)\)$")
RE_STEP = re.compile(
    r"^(?:clock \S+ \((?:rise|fall) edge\)|clock network delay \((?:ideal|propagated)\)"
    r"|clock source latency|clock uncertainty|clock reconvergence pessimism"
    r"|library (?:setup|hold) time|data (?:required|arrival) time|[\^v] (?:input|output) external delay"
    r"|(?:input|output) external delay|max_delay|min_delay|time borrowed from endpoint"
    r"|time given to startpoint)$")
RE_TITLE = re.compile(r"^==== (.+)$")
RE_GROUP_SLACK = re.compile(r"^(\S+)\s+(-?\d+\.?\d*|INF)$")
RE_CELLS = re.compile(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?cells$")
RE_CELL_ROW = re.compile(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?(\S+)$")
RE_AREA = re.compile(r"Chip area for (?:top )?module '\\?(\S+)':\s*([\d.]+)")
RE_CHECK = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)\.$")


class ParseError(Exception):
    pass


# ----------------------------------------------------------------------------
# Path reports
# ----------------------------------------------------------------------------
def unit_of(name):
    name = name.replace("\\", "")
    parts = name.split(".")
    return ".".join(parts[:-1]) if len(parts) > 1 else "(top)"


def instance_of(pin, cell):
    if cell in ("in", "out", "inout"):
        return pin
    return pin.rsplit("/", 1)[0]


def parse_paths(lines, where):
    """Parse report_checks full output into a list of paths."""
    paths = []
    path = None
    in_arrival = False
    for number, line in lines:
        text = line.rstrip()
        stripped = text.strip()
        if not stripped or RE_RULE.match(stripped) or RE_HEADER.match(text):
            continue
        if stripped == "No paths found.":
            continue
        match = RE_START.match(stripped)
        if match:
            path = {"start": match.group(1), "start_kind": match.group(2), "instances": [],
                    "slack": None, "where": f"{where}:{number}"}
            paths.append(path)
            in_arrival = True
            continue
        if path is None:
            raise ParseError(f"{where}:{number}: text outside a path: {stripped}")
        match = RE_END.match(stripped)
        if match:
            path["end"] = match.group(1)
            path["end_kind"] = match.group(2)
            continue
        match = RE_GROUP.match(stripped)
        if match:
            path["group"] = match.group(1)
            continue
        match = RE_TYPE.match(stripped)
        if match:
            path["type"] = match.group(1)
            continue
        match = RE_CORNER.match(stripped)
        if match:
            path["corner"] = match.group(1)
            continue
        match = RE_SLACK.match(stripped)
        if match:
            path["slack"] = float(match.group(1))
            continue
        match = RE_VALUES.match(text)
        if not match:
            raise ParseError(f"{where}:{number}: cannot parse: {stripped}")
        description = match.group(2).strip()
        if description == "data arrival time":
            in_arrival = False
            continue
        pin = RE_PIN.match(description)
        if not pin and not RE_STEP.match(description):
            raise ParseError(f"{where}:{number}: unknown step: {description}")
        if pin and in_arrival:
            instance = instance_of(pin.group(1), pin.group(2))
            if not path["instances"] or path["instances"][-1] != instance:
                path["instances"].append(instance)
    for path in paths:
        for key in ("end", "group", "type", "slack"):
            if path.get(key) is None:
                raise ParseError(f"{path['where']}: path without {key}")
        inner = [i for i in path["instances"] if i not in (path["start"], path["end"])]
        path["depth"] = len(set(inner))
    return paths


def split_sections(path):
    """Split a report into sections by its ==== titles."""
    if not path.is_file():
        raise ParseError(f"missing report {path}")
    sections = {}
    title = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = RE_TITLE.match(line)
        if match:
            title = match.group(1)
            sections[title] = []
            continue
        if title is None:
            if line.strip():
                raise ParseError(f"{path}:{number}: text before the first section")
            continue
        sections[title].append((number, line))
    if "end" not in sections:
        raise ParseError(f"{path}: report is truncated")
    return sections


def class_slacks(path):
    sections = split_sections(path)
    result = {}
    for name in CLASSES:
        key = f"class {name}"
        if key not in sections:
            raise ParseError(f"{path}: section {key} is missing")
        paths = parse_paths(sections[key], str(path))
        result[name] = min(paths, key=lambda p: p["slack"]) if paths else None
    return result


def unit_paths(path):
    sections = split_sections(path)
    result = {}
    for title, lines in sections.items():
        if title == "end":
            continue
        if not title.startswith("unit "):
            raise ParseError(f"{path}: unexpected section {title}")
        paths = parse_paths(lines, str(path))
        result[title[len("unit "):]] = min(paths, key=lambda p: p["slack"]) if paths else None
    if not result:
        raise ParseError(f"{path}: no unit sections")
    return result


def group_slacks(path):
    sections = split_sections(path)
    result = {}
    for delay in ("max", "min"):
        key = f"groups {delay}"
        if key not in sections:
            raise ParseError(f"{path}: section {key} is missing")
        groups = {}
        for number, line in sections[key]:
            stripped = line.strip()
            if not stripped or RE_RULE.match(stripped) or stripped.split() == ["Group", "Slack"]:
                continue
            if stripped == "No paths found.":
                continue
            match = RE_GROUP_SLACK.match(stripped)
            if not match:
                raise ParseError(f"{path}:{number}: cannot parse: {stripped}")
            value = match.group(2)
            groups[match.group(1)] = float("inf") if value == "INF" else float(value)
        result[delay] = groups
    return result


def failing_paths(path):
    if not path.is_file():
        raise ParseError(f"missing report {path}")
    lines = list(enumerate(path.read_text().splitlines(), 1))
    return parse_paths(lines, str(path))


# ----------------------------------------------------------------------------
# Synthesis statistics
# ----------------------------------------------------------------------------
def synth_stats(path):
    if not path.is_file():
        raise ParseError(f"missing report {path}")
    text = path.read_text().splitlines()
    cells = None
    area = None
    macros = {}
    for number, line in enumerate(text, 1):
        match = RE_AREA.search(line)
        if match:
            area = float(match.group(2))
            continue
        match = RE_CELLS.match(line)
        if match:
            cells = int(match.group(1))
            continue
        match = RE_CELL_ROW.match(line)
        if match and match.group(2).startswith("fake"):
            macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
    if cells is None or area is None:
        raise ParseError(f"{path}: cell count or area not found")
    return cells, area, macros


def check_setup(path):
    if not path.is_file():
        raise ParseError(f"missing report {path}")
    warnings = []
    for line in path.read_text().splitlines():
        match = RE_CHECK.match(line.strip())
        if match:
            warnings.append(f"{match.group(1)} {match.group(2)}")
    return warnings


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def slack_text(path):
    return "none" if path is None else f"{path['slack']:.1f}"


def short(name, width):
    name = name.replace("\\", "")
    return name if len(name) <= width else "..." + name[-(width - 3):]


def main():
    parser = argparse.ArgumentParser(description="Summarize the synthesis and timing reports.")
    parser.add_argument("build", type=Path, help="synthesis build folder (build/syn)")
    args = parser.parse_args()

    reports = args.build / "reports" / "asap7" / "tmu" / "base"
    sta = args.build / "sta"

    try:
        cells, area, macros = synth_stats(reports / "synth_stat.txt")
        classes = {}
        groups = {}
        failing = {}
        for corner in CORNERS:
            low = corner.lower()
            for delay in ("max", "min"):
                classes[corner, delay] = class_slacks(sta / f"{low}_{delay}_classes.rpt")
                failing[corner, delay] = failing_paths(sta / f"{low}_{delay}_failing.rpt")
            groups[corner] = group_slacks(sta / f"{low}_summary.rpt")
        units_worst = unit_paths(sta / "wc_max_units.rpt")
        warnings = check_setup(sta / "check_setup.rpt")
    except ParseError as error:
        print(f"FAIL: {error}")
        return 1

    # Synthesis
    print("Synthesis of tmu_top on ASAP7")
    print(f"  {'cells':<24}{cells:>12}")
    print(f"  {'area (um^2)':<24}{area:>12.1f}")
    detail = ", ".join(f"{name} x{count}" for name, count in sorted(macros.items()))
    print(f"  {'macros':<24}{sum(macros.values()):>12}  {detail}")
    print()

    # Worst slack per class
    print("Worst slack per class (ps)")
    head = "".join(f"{corner + ' ' + kind:>12}" for corner in CORNERS for kind in ("setup", "hold"))
    print(f"  {'class':<16}{head}")
    for name in CLASSES:
        row = "".join(f"{slack_text(classes[corner, delay][name]):>12}"
                      for corner in CORNERS for delay in ("max", "min"))
        print(f"  {name:<16}{row}")
    print()

    print("Worst slack per path group (ps)")
    for corner in CORNERS:
        for delay, kind in (("max", "setup"), ("min", "hold")):
            items = ", ".join(f"{group} {value:.1f}" for group, value in groups[corner][delay].items())
            print(f"  {corner} {kind:<6} {items if items else 'no paths'}")
    print()

    # Failing endpoints
    print("Failing endpoints (reported up to 400 per path group)")
    for corner in CORNERS:
        for delay, kind in (("max", "setup"), ("min", "hold")):
            paths = failing[corner, delay]
            worst = min((p["slack"] for p in paths), default=None)
            worst_text = "-" if worst is None else f"{worst:.1f}"
            print(f"  {corner} {kind:<6} {len(paths):>6} endpoints, worst {worst_text}")
    print()

    setup = sorted(failing["WC", "max"], key=lambda p: p["slack"])
    print(f"Top {TOP_PATHS} failing setup paths, WC")
    if not setup:
        print("  none")
    else:
        print(f"  {'slack':>8} {'depth':>5}  {'startpoint':<48} endpoint")
        for path in setup[:TOP_PATHS]:
            print(f"  {path['slack']:>8.1f} {path['depth']:>5}  {short(path['start'], 48):<48} "
                  f"{short(path['end'], 60)}")
    print()

    print("Worst failing setup path per unit of the endpoint, WC")
    units = {}
    for path in setup:
        units.setdefault(unit_of(path["end"]), []).append(path)
    if not units:
        print("  none")
    for unit, paths in sorted(units.items(), key=lambda item: item[1][0]["slack"]):
        worst = paths[0]
        print(f"  {unit:<28} {len(paths):>5} endpoints  worst {worst['slack']:>8.1f}  "
              f"depth {worst['depth']:>3}  from {short(worst['start'], 50)}")
    print()

    print("Worst setup path into every unit, WC")
    print(f"  {'unit':<44} {'slack':>8} {'depth':>5}  startpoint")
    ranked = sorted(units_worst.items(),
                    key=lambda item: float("inf") if item[1] is None else item[1]["slack"])
    for unit, path in ranked:
        if path is None:
            print(f"  {short(unit, 44):<44} {'none':>8}")
            continue
        print(f"  {short(unit, 44):<44} {path['slack']:>8.1f} {path['depth']:>5}  "
              f"{short(path['start'], 56)}")
    print()

    if warnings:
        print("check_setup")
        for warning in warnings:
            print(f"  {warning}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
