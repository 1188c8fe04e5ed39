#!/usr/bin/env python3
# ============================================================================
# gate_case.py : full-size case for the gate-level run
# ============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.normpath(os.path.join(HERE, "..", "model")))

import gen_cases as gc  # noqa: E402
import tmu_model as tm  # noqa: E402

NAME = "gate_cal_prop"
REPS = 16
SLOT = 50
# Start phases near the arbiter decision bounds at 0, T/2, 3T/4 and 7T/8
ANCHORS = (0.0, 0.5, 0.75, 0.875, 0.999)


def case_gate_cal_prop():
    b = gc.Builder(NAME, "calibration at 2^23 hits with records, then a calibrated propagation delay",
                   (24, 23), 201)
    hits_log2 = b.build[1]

    # Calibration with records, stream ready
    b.write(150, tm.REG_CTRL, 0x2)
    b.write(150, tm.REG_CMD, tm.CMD_CAL_START)
    done = 150 + (1 << hits_log2) + 1000
    b.read(done, tm.REG_STATUS, 0x380)

    # One propagation-delay job on the calibrated tables
    phases = [(ANCHORS[i % len(ANCHORS)] + b.rng.uniform(-0.02, 0.02)) % 1.0 for i in range(REPS)]
    intervals = b.rng.uniform(0.1e6, 30.0 * gc.T, REPS)
    b.push(done + 20, mode=2, start=gc.START_CH, stop=gc.STOP_CH, reps=REPS, tag=0x96, hist_shift=12)
    last = gc.slot_pairs(b, done + 100, REPS, SLOT, intervals, phases)
    b.read(last + 200, tm.REG_JOBS_DONE)
    b.end = last + 300
    return b


def main():
    parser = argparse.ArgumentParser(description="write the gate-level case file")
    parser.add_argument("--out", required=True, help="directory for the case file")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    builder = case_gate_cal_prop()
    model = gc.emit(builder, gc.tap_profile(), args.out, False)
    kinds = {}
    for record in model.records:
        kinds[record.kind] = kinds.get(record.kind, 0) + 1
    print(f"{builder.name}: build {builder.build[0]} {builder.build[1]}, end {builder.end},"
          f" records {len(model.records)} {kinds}")

    # A timing warning means the stimulus is not what the case intends
    status = 0
    for text in model.warnings:
        print(f"    warning: {text}")
        status = 1
    if "unknown" in kinds:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
