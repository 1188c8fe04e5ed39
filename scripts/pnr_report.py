#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : pass or miss of each layout run
# ============================================================================

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STAGE_DIR = Path("asap7/tmu/base")
SECTIONS = ["check_setup", "unconstrained endpoints", "routing", "sampler skew", "end"] + \
    [f"corner {corner}" for corner in CORNERS]
CORNER_KEYS = ("setup_ws", "hold_ws", "setup_fail", "hold_fail")

# Units with level ports, their count, and the bound on the skew of the
# phase-shifted sampler (interface specification, section 4.2): T/32 in ps
LEVEL_UNITS = {"tmu_coarse": 3, "tmu_top": 3}
SKEW_LIMIT = 2777.78 / 32
SKEW_LINE = re.compile(r"(\S+) (WC|BC) (max|min) (-?\d+(?:\.\d+)?)")
SLACK = re.compile(r"(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)")
COLUMNS = [("unit", 18), ("commit", 8), ("cells", 7), ("area", 9), ("die area", 10)] + \
    [(f"{corner} {kind}", 9) for corner in CORNERS for kind in ("setup", "hold")] + \
    [("skew", 7), ("drc", 5), ("unrouted", 9), ("result", 0)]


class Miss(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    return path.read_text()


def metric(path, key):
    try:
        value = json.loads(read(path))[key]
    except (json.JSONDecodeError, KeyError) as error:
        raise Miss(f"{path}: no {key} ({error})")
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise Miss(f"{path}: {key} is not a number ({value!r})")
    return value


def sections(path):
    parts, name = {}, None
    for line in read(path).splitlines():
        if line.startswith("==== "):
            name = line[5:]
            if name in parts:
                raise Miss(f"{path}: section '{name}' twice")
            parts[name] = []
        elif name is None:
            raise Miss(f"{path}: text before the first section")
        elif line.strip():
            parts[name].append(line.strip())
    for name in SECTIONS:
        if name not in parts:
            raise Miss(f"{path}: no section '{name}'")
    for name in parts:
        if name not in SECTIONS and not name.startswith("path "):
            raise Miss(f"{path}: unknown section '{name}'")
    return parts


def numbers(lines, keys, where):
    found = {}
    for line in lines:
        fields = line.split()
        if len(fields) != 2 or not re.fullmatch(r"-?\d+(\.\d+)?", fields[1]) or fields[0] in found:
            raise Miss(f"{where}: cannot parse '{line}'")
        found[fields[0]] = float(fields[1])
    for key in keys:
        if key not in found:
            raise Miss(f"{where}: no {key}")
    return found


def negative(value):
    return math.copysign(1.0, value) < 0


def check_unit(run):
    stage = STAGE_DIR
    if not (run / "logs" / stage).is_dir():
        found = sorted((run / "logs" / "asap7").glob("*/base"))
        if len(found) == 1:
            stage = found[0].relative_to(run / "logs")
    logs, reports = (run / kind / stage for kind in ("logs", "reports"))
    # A run whose RTL or implementation files differed from its commit is marked
    commit = read(run / "src" / "commit.txt").splitlines() or ["(empty)"]
    row = {"commit": commit[0][:7] + ("+" if len(commit) > 1 else ""),
           "cells": metric(logs / "5_1_grt.json", "globalroute__design__instance__count__stdcell"),
           "area": float(metric(logs / "6_report.json", "finish__design__instance__area")),
           "die area": float(metric(logs / "6_report.json", "finish__design__die__area")),
           "drc": metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")}
    path = reports / "6_corners.rpt"
    parts = sections(path)
    misses = [f"{len(parts[name])} lines of {name}"
              for name in ("check_setup", "unconstrained endpoints") if parts[name]]
    for corner in CORNERS:
        found = numbers(parts[f"corner {corner}"], CORNER_KEYS, path)
        for kind in ("setup", "hold"):
            row[f"{corner} {kind}"] = found[f"{kind}_ws"]
            if negative(found[f"{kind}_ws"]) or found[f"{kind}_fail"] > 0:
                misses.append(f"{corner} {kind}")

    # Named paths, read for their slack line only
    for name in (name for name in parts if name.startswith("path ")):
        slacks = [SLACK.fullmatch(line) for line in parts[name] if "slack" in line]
        if len(slacks) != 1 or not slacks[0]:
            raise Miss(f"{path}: no single slack line in '{name}'")
        if negative(float(slacks[0][1])):
            misses.append(name)

    # Phase-shifted sampler skew, one line per port, corner and delay kind
    skews = {}
    for line in parts["sampler skew"]:
        found = SKEW_LINE.fullmatch(line)
        if not found or found.group(1, 2, 3) in skews:
            raise Miss(f"{path}: cannot parse '{line}' in 'sampler skew'")
        skews[found.group(1, 2, 3)] = float(found[4])
    expected = len(CORNERS) * 2 * LEVEL_UNITS.get(run.name, 0)
    if len(skews) != expected:
        raise Miss(f"{path}: {len(skews)} sampler skew lines, expected {expected}")
    if skews:
        row["skew"] = max(abs(value) for value in skews.values())
        if row["skew"] > SKEW_LIMIT:
            misses.append(f"sampler skew {row['skew']:.1f} ps")

    # The router writes one entry per violation left after its last pass
    drc_lines = [line for line in read(reports / "5_route_drc.rpt").splitlines() if line.strip()]
    if drc_lines:
        misses.append(f"{len(drc_lines)} lines of 5_route_drc.rpt")
    row["unrouted"] = int(numbers(parts["routing"], ["unrouted_nets"], path)["unrouted_nets"])
    misses += [name for name in ("drc", "unrouted") if row[name] != 0]
    row["result"] = "MISS " + ", ".join(misses) if misses else "pass"
    return row


def check_grt(run, name="5_grt_corners.rpt"):
    """Whole block after global route or placement: slacks and the abort path."""
    stage = next(iter(sorted((run / "reports" / "asap7").glob("*/base"))), None)
    if stage is None:
        raise Miss(f"no reports in {run}")
    path = stage / name
    parts, name = {}, None
    for line in read(path).splitlines():
        if line.startswith("==== "):
            name = line[5:]
            parts[name] = []
        elif name is not None and line.strip():
            parts[name].append(line.strip())
    expected = [f"corner {corner}" for corner in CORNERS] + ["abort sources", "end"] + \
        [f"path abort, {corner} {delay}" for corner in CORNERS for delay in ("max", "min")]
    for name in expected:
        if name not in parts:
            raise Miss(f"{path}: no section '{name}'")
    logs = run / "logs" / stage.relative_to(run / "reports")
    stage_log = "5_1_grt.json" if name.startswith("5") else "3_5_place_dp.json"
    stage_key = "globalroute" if name.startswith("5") else "detailedplace"
    print(f"cells {metric(logs / stage_log, f'{stage_key}__design__instance__count__stdcell')}")
    misses = []
    for corner in CORNERS:
        found = numbers(parts[f"corner {corner}"], CORNER_KEYS, path)
        print(f"{corner} setup {found['setup_ws']:+.1f} hold {found['hold_ws']:+.1f} "
              f"failing {found['setup_fail']:.0f} setup, {found['hold_fail']:.0f} hold")
        misses += [f"{corner} {kind}" for kind in ("setup", "hold")
                   if negative(found[f"{kind}_ws"]) or found[f"{kind}_fail"] > 0]
    print("abort sources: " + " ".join(parts["abort sources"]))
    for corner in CORNERS:
        for delay in ("max", "min"):
            name = f"path abort, {corner} {delay}"
            slacks = [SLACK.fullmatch(line) for line in parts[name] if "slack" in line]
            if len(slacks) != 1 or not slacks[0]:
                raise Miss(f"{path}: no single slack line in '{name}'")
            print(f"{name}: {float(slacks[0][1]):+.1f}")
    return misses


def main():
    if len(sys.argv) in (3, 4) and sys.argv[1] == "--grt":
        try:
            misses = check_grt(Path(sys.argv[2]), *sys.argv[3:])
        except Miss as error:
            print(f"FAIL {error}")
            return 1
        print("MISS " + ", ".join(misses) if misses else "pass")
        return 1 if misses else 0
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py RUN_HOME [UNIT ...] | --grt RUN [REPORT]")
    home = Path(sys.argv[1])
    units = sys.argv[2:] or sorted(path.name for path in home.glob("*") if (path / "logs").is_dir())
    if not units:
        sys.exit(f"FAIL: no runs in {home}")
    print("".join(f"{name:<{width}}" for name, width in COLUMNS).rstrip())
    failed = False
    for unit in units:
        try:
            row = check_unit(home / unit)
        except Miss as error:
            row = {"result": f"FAIL {error}"}
        failed |= row["result"] != "pass"
        text = {name: f"{item:+.1f}" if name[:2] in CORNERS else f"{item:.1f}" if isinstance(item, float)
                else str(item) for name, item in row.items()} | {"unit": unit}
        print("".join(f"{text.get(name, '-'):<{width}}" for name, width in COLUMNS).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
