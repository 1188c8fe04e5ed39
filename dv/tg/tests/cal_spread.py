#!/usr/bin/env python3
# ============================================================================
# cal_spread.py : edge spread of a calibration target log
# ============================================================================

import argparse
import sys

T_FS         = 2_777_778
D_FS         = 1_000_000
TARGET_STEPS = 2.5
NOMINAL      = 0.5
CHANNELS     = 6
ACT_OPEN     = 1
CH_C0        = 4


def read_log(path):
    events = []
    edges = []
    fixture_cycle = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            kind = line[0]
            if kind == "ev":
                events.append((int(line[1]), int(line[2]), int(line[3]), int(line[4]), int(line[6])))
            elif kind == "ref":
                events.append((int(line[1]), int(line[2]), -1, -1, int(line[4])))
            elif kind == "edge":
                edges.append((int(line[1]), int(line[2]), int(line[3]), int(line[4])))
            elif kind == "fix" and int(line[1]) == 0 and int(line[3]) == 0:
                fixture_cycle = int(line[2])
    if len(events) != len(edges):
        raise ValueError(f"{path}: {len(events)} ev and ref lines but {len(edges)} edge lines")
    return events, edges, fixture_cycle


def main():
    parser = argparse.ArgumentParser(description="Spread of the run edges after calibration.")
    parser.add_argument("log")
    args = parser.parse_args()

    events, edges, cal_end = read_log(args.log)
    if cal_end is None:
        print(f"FAIL: {args.log}: no return of the fixture route to 0 on instance 0")
        return 1
    offsets = {}
    for (inst, cycle, pin, chan, action), (edge_inst, edge_pin, edge_chan, time) in zip(events, edges):
        if inst != 0 or cycle <= cal_end or pin < 0:
            continue
        if (edge_inst, edge_pin, edge_chan) != (inst, pin, chan):
            raise ValueError(f"{args.log}: edge line out of step with its event in cycle {cycle}")
        if chan == CH_C0 and action == ACT_OPEN:
            continue
        residual = (time - D_FS - NOMINAL * T_FS) % T_FS
        if residual > T_FS / 2:
            residual -= T_FS
        offsets.setdefault((pin, chan), []).append(residual)
    if len(offsets) != 8 * CHANNELS:
        print(f"FAIL: {args.log}: edges of {len(offsets)} channels after calibration, 48 expected")
        return 1

    values = [value for channel in offsets.values() for value in channel]
    spread = max(values) - min(values)
    step = T_FS / 256
    worst = max(offsets, key=lambda key: max(abs(v) for v in offsets[key]))
    verdict = "PASS" if spread <= TARGET_STEPS * step else "FAIL"
    print(f"{verdict}: spread {spread / 1000:.1f} ps ({spread / step:.2f} steps, target {TARGET_STEPS} steps) "
          f"over {len(values)} edges of 48 channels, largest residual on pin {worst[0]} channel {worst[1]}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
