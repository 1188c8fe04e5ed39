#!/usr/bin/env python3
# ============================================================================
# synth_report.py : summary of synthesis and OpenSTA reports
# ============================================================================

import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = (("max", "setup"), ("min", "hold"))
CLASSES = ("clk->clk", "clk->clk_ps", "clk_ps->clk", "clk_ps->clk_ps", "in->reg", "reg->out")

# Every line form of a report_checks path
STEP = (r"clock \S+ \((?:rise|fall) edge\)|clock network delay \((?:ideal|propagated)\)|clock source latency"
        r"|clock uncertainty|clock reconvergence pessimism|library (?:setup|hold) time|data required time"
        r"|[\^v] (?:input|output) external delay|(?:input|output) external delay|max_delay|min_delay"
        r"|time borrowed from endpoint|time given to startpoint")
PATH_LINE = re.compile(
    r"(?P<skip>|-+|No paths found\.|(?:Fanout\s+)?(?:Cap\s+)?(?:Slew\s+)?Delay\s+Time\s+Description)"
    r"|Startpoint: (?P<start>\S+) \(.*\)|Endpoint: (?P<end>\S+) \(.*\)|Path Group: (?P<group>\S+)"
    r"|Path Type: (?P<type>max|min)|(?:Corner|Scene): \S+|(?P<slack>-?\d+\.?\d*)\s+slack \((?:MET|VIOLATED)\)"
    r"|(?:-?(?:\d+\.?\d*|inf)\s+)+(?:(?P<arrival>data arrival time)|[\^v] (?P<pin>\S+) \((?P<cell>\S+)\)|"
    + STEP + ")")
GROUP_LINE = re.compile(r"(?P<skip>|-+|Group\s+Slack|No paths found\.)"
                        r"|(?P<group>\S+)\s+(?P<slack>-?\d+\.?\d*|INF)")
WARNING_LINE = re.compile(r"Warning: There (?:is|are) (?P<count>\d+) (?P<text>.+)\.")

# The first stage of each level synchronizer is timed by the level window
# bounds alone, from an unclocked port, so check_setup lists it.
LEVEL_SYNC = re.compile(r"\S*\.u_sync_level\.stage_q\[0\]\S*/D")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return list(enumerate(path.read_text().splitlines(), 1))


def sections(path, required):
    """Lines under each '==== title' of a report that must end in '==== end'."""
    found, title = {}, None
    for number, line in read(path):
        if line.startswith("==== "):
            title = line[5:]
            found[title] = []
        elif title is not None:
            found[title].append((number, line))
        elif line.strip():
            raise ReportError(f"{path}:{number}: text before the first section")
    for title in required + ["end"]:
        if title not in found:
            raise ReportError(f"{path}: section '{title}' is missing, or the report is truncated")
    return found


def paths(path, lines):
    """Startpoint, endpoint, slack and logic depth of every path, worst first."""
    result = []
    for number, line in lines:
        match = PATH_LINE.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {line.strip()}")
        if match["start"]:
            where = f"{path}:{number}"
            result.append({"start": match["start"], "cells": set(), "arrival": True, "where": where})
        elif match["skip"] is None and not result:
            raise ReportError(f"{path}:{number}: text outside a path: {line.strip()}")
        elif match["arrival"]:
            result[-1]["arrival"] = False
        elif match["pin"] and result[-1]["arrival"] and match["cell"] not in ("in", "out", "inout"):
            result[-1]["cells"].add(match["pin"].rsplit("/", 1)[0])
        elif match["skip"] is None:
            result[-1].update({key: match[key] for key in ("end", "group", "type", "slack") if match[key]})
    for item in result:
        if not all(key in item for key in ("end", "group", "type", "slack")):
            raise ReportError(f"{item['where']}: path without endpoint, group, type or slack")
        item["slack"] = float(item["slack"])
        item["depth"] = len(item["cells"] - {item["start"], item["end"]})
    return sorted(result, key=lambda item: item["slack"])


def short(name, width):
    name = name.replace("\\", "")
    return name if len(name) <= width else "..." + name[3 - width:]


def slack(path):
    return "none" if path is None else f"{path['slack']:.1f}"


def negative(value):
    return math.copysign(1.0, value) < 0


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
parser = argparse.ArgumentParser(description="Summarize the synthesis and timing reports.")
parser.add_argument("build", type=Path, help="synthesis build folder (build/syn)")
parser.add_argument("--top", default="tmu_top", help="top module of the run")
parser.add_argument("--nickname", default="tmu", help="design nickname of the flow configuration")
arguments = parser.parse_args()
build = arguments.build
sta = build / "sta"
try:
    stat = build / f"reports/asap7/{arguments.nickname}/base/synth_stat.txt"
    text = "\n".join(line for _, line in read(stat))
    cells = re.search(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?cells$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?\S+':\s*([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{stat}: cell count or area not found")
    macros = {}
    for count, name in re.findall(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?(fake\S+)$", text, re.M):
        macros[name] = macros.get(name, 0) + int(count)

    classes, groups, failing = {}, {}, {}
    for corner in CORNERS:
        summary = sta / f"{corner.lower()}_summary.rpt"
        summary_sections = sections(summary, ["groups max", "groups min"])
        for delay, _ in CHECKS:
            report = sta / f"{corner.lower()}_{delay}_classes.rpt"
            found = sections(report, [f"class {name}" for name in CLASSES])
            for name in CLASSES:
                classes[corner, delay, name] = (paths(report, found[f"class {name}"]) or [None])[0]
            report = sta / f"{corner.lower()}_{delay}_failing.rpt"
            failing[corner, delay] = paths(report, read(report))
            groups[corner, delay] = []
            for number, line in summary_sections[f"groups {delay}"]:
                match = GROUP_LINE.fullmatch(line.strip())
                if not match:
                    raise ReportError(f"{summary}:{number}: cannot parse: {line.strip()}")
                if match["group"]:
                    groups[corner, delay].append((match["group"], float(match["slack"])))

    report = sta / "wc_max_units.rpt"
    units = {title: paths(report, lines) for title, lines in sections(report, []).items() if title != "end"}
    if not units or any(not title.startswith("unit ") for title in units):
        raise ReportError(f"{report}: no unit sections, or a section that is not a unit")
    warnings = []
    for number, line in read(sta / "check_setup.rpt"):
        match = WARNING_LINE.fullmatch(line)
        if match:
            warnings.append((int(match["count"]), match["text"], []))
        elif warnings and line.startswith("  ") and line.strip():
            warnings[-1][2].append(line.strip())
        elif line.strip():
            raise ReportError(f"{sta / 'check_setup.rpt'}:{number}: cannot parse: {line.strip()}")
except ReportError as error:
    print(f"FAIL: {error}")
    sys.exit(1)

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
print(f"Synthesis of {arguments.top} on ASAP7")
print(f"  {'cells':<24}{int(cells.group(1)):>12}")
print(f"  {'area (um^2)':<24}{float(area.group(1)):>12.1f}")
print(f"  {'macros':<24}{sum(macros.values()):>12}  "
      + ", ".join(f"{name} x{count}" for name, count in sorted(macros.items())))

print("\nWorst slack per class (ps)")
print(f"  {'class':<16}" + "".join(f"{corner + ' ' + kind:>12}" for corner in CORNERS for _, kind in CHECKS))
for name in CLASSES:
    print(f"  {name:<16}" + "".join(f"{slack(classes[corner, delay, name]):>12}"
                                    for corner in CORNERS for delay, _ in CHECKS))

print("\nWorst slack per path group (ps)")
for corner in CORNERS:
    for delay, kind in CHECKS:
        print(f"  {corner} {kind:<6} "
              + (", ".join(f"{name} {value:.1f}" for name, value in groups[corner, delay]) or "no paths"))

print("\nFailing endpoints (reported up to 400 per path group, hold is repaired in layout)")
for corner in CORNERS:
    for delay, kind in CHECKS:
        found = failing[corner, delay]
        print(f"  {corner} {kind:<6} {len(found):>6} endpoints, worst {slack(found[0]) if found else '-'}")

setup = failing["WC", "max"]
print("\nTop 10 failing setup paths, WC")
print(f"  {'slack':>8} {'depth':>5}  {'startpoint':<48} endpoint" if setup else "  none")
for path in setup[:10]:
    print(f"  {path['slack']:>8.1f} {path['depth']:>5}  {short(path['start'], 48):<48} "
          f"{short(path['end'], 60)}")

print("\nWorst failing setup path per unit of the endpoint, WC")
by_unit = {}
for path in setup:
    by_unit.setdefault(path["end"].replace("\\", "").rpartition(".")[0] or "(top)", []).append(path)
for unit, found in by_unit.items():
    print(f"  {unit:<28} {len(found):>5} endpoints  worst {found[0]['slack']:>8.1f}  "
          f"depth {found[0]['depth']:>3}  from {short(found[0]['start'], 50)}")
if not by_unit:
    print("  none")

print("\nWorst setup path into every unit, WC")
print(f"  {'unit':<44} {'slack':>8} {'depth':>5}  startpoint")
for title, found in sorted(units.items(), key=lambda item: item[1][0]["slack"] if item[1] else float("inf")):
    detail = f" {found[0]['depth']:>5}  {short(found[0]['start'], 56)}" if found else ""
    print(f"  {short(title[5:], 44):<44} {slack(found[0] if found else None):>8}{detail}")

if warnings:
    print("\ncheck_setup\n" + "\n".join(f"  {count} {text}" for count, text, _ in warnings))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# Hold is repaired in layout, where the clock trees exist, so only setup
# fails here.
misses = []
for corner in CORNERS:
    setup = [value for _, value in groups[corner, "max"]]
    setup += [classes[corner, "max", name]["slack"] for name in CLASSES if classes[corner, "max", name]]
    if failing[corner, "max"] or any(negative(value) for value in setup):
        misses.append(f"negative setup slack at {corner}")
for count, text, names in warnings:
    if text != "unconstrained endpoints" or count != len(names) \
            or not all(LEVEL_SYNC.fullmatch(name) for name in names):
        misses.append(f"check_setup: {count} {text}")
for miss in misses:
    print(f"FAIL: {miss}")
sys.exit(1 if misses else 0)
