#!/usr/bin/env python3
# ============================================================================
# check.py : compare a testbench output with the reference model
# ============================================================================

import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tmu_records as rec  # noqa: E402
from tmu_case import read_case, read_output, split_records  # noqa: E402
from tmu_model import predict  # noqa: E402


def describe(beats):
    if not beats:
        return ["  (none)"]
    names = rec.payload_names(beats[0], len(beats) - 1)
    lines = ["  header  " + rec.header_text(beats[0])]
    for name, word in zip(names, beats[1:]):
        lines.append(f"  {name:<10}{rec.beat_text(name, word)}")
    return lines


def compare_lines(expected, seen):
    """Header and every beat that differs, as (field, expected, seen)."""
    lines = []
    if expected[:1] != seen[:1]:
        lines.append("  header")
        lines.append("    expected " + rec.header_text(expected[0]))
        lines.append("    seen     " + (rec.header_text(seen[0]) if seen else "(none)"))
    names = rec.payload_names(expected[0], max(len(expected), len(seen)) - 1)
    shown = 0
    for index in range(1, max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want == got:
            continue
        name = names[index - 1]
        lines.append(f"  {name}")
        lines.append("    expected " + (rec.beat_text(name, want) if want is not None else "(none)"))
        lines.append("    seen     " + (rec.beat_text(name, got) if got is not None else "(none)"))
        shown += 1
        if shown >= 8:
            lines.append("  (further differences not shown)")
            break
    return lines


def check_cal_invariants(expected, seen):
    """Checks of a calibration record whose hits depend on pause timing."""
    problems = []
    if seen[:1] != expected.beats[:1]:
        problems.append("header differs")
    if len(seen) != 257:
        return problems + [f"{len(seen) - 1} payload beats instead of 256"]
    hits = [word >> 32 & 0xFFFFFF for word in seen[1:]]
    centers = [word & 0x3FFFF for word in seen[1:]]
    for k, word in enumerate(seen[1:]):
        if word >> 56 != k or word >> 18 & 0x3FFF:
            problems.append(f"beat {k} has bin {word >> 56} or nonzero reserved bits")
            break
    hits_log2 = expected.hits_log2
    if sum(hits) != 1 << hits_log2:
        problems.append(f"total hits {sum(hits)} instead of {1 << hits_log2}")
    want = rec.cal_table(hits, hits_log2)
    for k in range(256):
        if want[k] != centers[k]:
            problems.append(f"bin {k} center {centers[k]} but the reported hits give {want[k]}")
            break
    for k in range(1, 256):
        if centers[k] < centers[k - 1]:
            problems.append(f"centers fall from bin {k - 1} to bin {k}")
            break
    return problems


def metrics(model, seen_records):
    lines = []
    errors = []
    for expected, seen in zip(model.records, seen_records):
        if expected.truth is None or len(seen) != 2:
            continue
        errors.append(rec.signed64(seen[1]) - expected.truth)
    if errors:
        rms = math.sqrt(sum(e * e for e in errors) / len(errors)) / 1000.0
        worst = max(abs(e) for e in errors) / 1000.0
        lines.append(f"intervals {len(errors)}: rms error {rms:.3f} ps, largest {worst:.3f} ps")
    for expected, seen in zip(model.records, seen_records):
        if not seen or seen[0] >> 60 != rec.REC_CAL or len(seen) != 257:
            continue
        line = seen[0] >> 56 & 0xF
        truth, reachable = model.macro.true_centers(line)
        worst = 0.0
        for k in range(256):
            hits = seen[k + 1] >> 32 & 0xFFFFFF
            if reachable[k] and hits:
                error = ((seen[k + 1] & 0x3FFFF) - truth[k]) * model.period / 65536.0 / 1000.0
                worst = max(worst, abs(error))
        lines.append(f"calibration line {line}: largest bin-center error {worst:.3f} ps")
    return lines


def main():
    parser = argparse.ArgumentParser(description="check a top-level run against the model")
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--metrics", action="store_true", help="print accuracy against the line truth")
    parser.add_argument("--warnings", action="store_true", help="print the model's timing warnings")
    args = parser.parse_args()

    name = os.path.basename(args.case).rsplit(".", 1)[0]
    try:
        case = read_case(args.case)
        out = read_output(args.out)
    except (OSError, ValueError) as error:
        print(f"FAIL {name}: {error}")
        return 1

    problems = [f"testbench: {text}" for text in out.errors]
    if out.done is None:
        problems.append("no 'done' line, the run did not reach its end")

    model = predict(case, out)
    seen_records, partial = split_records(out.beats)
    seen_beats = [[data for _, data in record] for record in seen_records]
    if args.warnings:
        for text in model.warnings:
            print(f"note {name}: {text}")

    report = []
    for index, expected in enumerate(model.records):
        if index >= len(seen_beats):
            report.append(f"record {index}: expected but not seen ({expected.context})")
            report += describe(expected.beats)
            break
        seen = seen_beats[index]
        cycle = seen_records[index][0][0]
        if expected.kind == "unknown":
            report.append(f"record {index}: the model cannot predict it ({expected.context})")
            break
        if expected.kind == "cal_invariant":
            failures = check_cal_invariants(expected, seen)
            if failures:
                report.append(f"record {index} (first beat in cycle {cycle}): {expected.context}")
                report += ["  " + text for text in failures]
                break
            continue
        if seen != expected.beats:
            report.append(f"record {index} (first beat in cycle {cycle})")
            report.append(f"  stimulus: {expected.context}")
            report += compare_lines(expected.beats, seen)
            break
    else:
        if len(seen_beats) > len(model.records):
            index = len(model.records)
            report.append(f"record {index} (first beat in cycle {seen_records[index][0][0]}): seen but not expected")
            report += describe(seen_beats[index])
    if partial:
        report.append(f"{len(partial)} beats after the last tlast, first in cycle {partial[0][0]}")

    if args.metrics:
        for text in metrics(model, seen_beats):
            print(f"metric {name}: {text}")

    if problems or report:
        print(f"FAIL {name}")
        for text in problems[:5]:
            print(f"  {text}")
        for text in report:
            print(text)
        return 1
    print(f"PASS {name}: {len(model.records)} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
