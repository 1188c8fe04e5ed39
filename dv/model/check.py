#!/usr/bin/env python3
# ============================================================================
# check.py : compare a testbench output with the reference model
# ============================================================================

import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_invariants  # noqa: E402
import tmu_records as rec  # noqa: E402
from tmu_case import READ_ERROR, irq_mismatches, read_case, read_output, split_records  # noqa: E402
from tmu_model import predict  # noqa: E402

OPTIONS = {"meta-both", "meta-bubble"}


# ----------------------------------------------------------------------------
# Record text
# ----------------------------------------------------------------------------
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


# ----------------------------------------------------------------------------
# Special record checks
# ----------------------------------------------------------------------------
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


def check_meta(case, out):
    """Case options that ask for random resolutions of a given kind."""
    problems = [f"unknown checker option '{option}'" for option in sorted(case.options - OPTIONS)
                if not check_invariants.options_ok(option)]
    if "meta-both" in case.options:
        groups = {"tap": set(out.meta_tap.values())}
        for (domain, _, _), value in out.meta_sync.items():
            groups.setdefault(f"{domain} synchronizer", set()).add(value)
        for kind in ("tap", "main synchronizer", "ps synchronizer"):
            if groups.get(kind, set()) != {0, 1}:
                problems.append(f"{kind} resolutions {sorted(groups.get(kind, set()))}, both values expected")
    if "meta-bubble" in case.options:
        words = {}
        for (line, cycle, tap), value in out.meta_tap.items():
            words.setdefault((line, cycle), []).append((tap, value))
        bubbles = [key for key, taps in words.items()
                   if any(v0 == 0 and v1 == 1 and t1 > t0 for t0, v0 in taps for t1, v1 in taps)]
        if not bubbles:
            problems.append("no word with a resolved zero below a resolved one")
    return problems


# ----------------------------------------------------------------------------
# Comparison of one prediction with the run
# ----------------------------------------------------------------------------
def compare(model, seen_records):
    """Report lines of the first difference."""
    seen_beats = [[data for _, data in record] for record in seen_records]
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
        if seen == expected.beats:
            continue
        report.append(f"record {index} (first beat in cycle {cycle})")
        report.append(f"  stimulus: {expected.context}")
        report += compare_lines(expected.beats, seen)
        break
    else:
        if len(seen_beats) > len(model.records):
            index = len(model.records)
            report.append(f"record {index} (first beat in cycle {seen_records[index][0][0]}): seen but not expected")
            report += describe(seen_beats[index])
    return report


def check_read_cycles(case, model, out):
    """Every read completes in the access cycle that the register timing gives."""
    problems = []
    indices = [index for index, command in enumerate(case.commands) if command.kind in ("read", "read_err")]
    for index, read in zip(indices, out.reads):
        expected = model.read_cycles.get(index)
        if expected is not None and read[0] != expected:
            command = case.commands[index]
            problems.append(f"read of 0x{read[1]:03x} (case line {command.line_no}) completed in cycle {read[0]},"
                            f" expected cycle {expected}")
    if len(out.reads) < len(indices) and out.done is not None:
        problems.append(f"{len(indices)} reads in the case, {len(out.reads)} in the output")
    return problems


# ----------------------------------------------------------------------------
# Register reads and irq_o
# ----------------------------------------------------------------------------
# The testbench compares each read and irq sample with the value in the case,
# which assumes the earliest statistics events. The checker judges the values
# that differ, because only the stream cycles of the run bound those events.


def check_values(case, model, out):
    """Problems, testbench errors judged here, and (reads in event windows, reads)."""
    problems = []
    judged = set()
    lines = {command.line_no: index for index, command in enumerate(case.commands)}
    irq_seen = {lines[line]: value for line, value in irq_mismatches(out).items() if line in lines}
    checked = set()
    windowed = 0
    total = 0
    indices = [index for index, command in enumerate(case.commands) if command.kind in ("read", "read_err")]
    for index, read in zip(indices, out.reads):
        command = case.commands[index]
        if command.kind != "read":
            continue
        total += 1
        expected = int(command.args[1], 0)
        mask = int(command.args[2], 0)
        seen = read[2] & mask
        choices = model.read_choices.get(index) or set()
        allowed = {value & mask for value in choices}
        if len(allowed) > 1:
            windowed += 1
        if seen != expected and seen not in allowed:
            text = " or ".join(f"0x{value:08x}" for value in sorted(allowed)) or "an error"
            problems.append(f"read of 0x{read[1]:03x} (case line {command.line_no}) in cycle {read[0]}:"
                            f" 0x{seen:08x} under mask 0x{mask:08x}, expected {text}")
        checked.add(command.line_no)
    for text in out.errors:
        match = READ_ERROR.match(text)
        if match and int(match.group(1)) in checked:
            judged.add(text)

    for index, command in enumerate(case.commands):
        if command.kind != "irq" or index not in model.irq_choices:
            continue
        total += 1
        expected = int(command.args[0], 0)
        seen = expected
        if index in irq_seen:
            seen, text = irq_seen[index]
            judged.add(text)
        allowed = model.irq_choices[index]
        if len(allowed) > 1:
            windowed += 1
        if seen != expected and seen not in allowed:
            problems.append(f"irq_o (case line {command.line_no}) is {seen}, expected {sorted(allowed)}")
    problems += [f"model: {text}" for text in model.violations]
    return problems, judged, (windowed, total)


# ----------------------------------------------------------------------------
# Accuracy against the line truth
# ----------------------------------------------------------------------------
def interval_errors(model, seen_records):
    errors = []
    for expected, seen in zip(model.records, seen_records):
        if expected.truth is None or len(seen) != 2:
            continue
        if seen[0] >> 13 & 0xF:
            continue
        errors.append(rec.signed64(seen[1]) - expected.truth)
    return errors


def center_errors(model, seen_records):
    """Largest bin-center error in ps of every calibration record, by line."""
    worst_by_line = {}
    for seen in seen_records:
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
        worst_by_line[line] = worst
    return worst_by_line


def metrics(model, seen_records):
    lines = []
    errors = interval_errors(model, seen_records)
    if errors:
        rms = math.sqrt(sum(e * e for e in errors) / len(errors)) / 1000.0
        worst = max(abs(e) for e in errors) / 1000.0
        lines.append(f"intervals {len(errors)}: rms error {rms:.3f} ps, largest {worst:.3f} ps")
    for line, worst in sorted(center_errors(model, seen_records).items()):
        lines.append(f"calibration line {line}: largest bin-center error {worst:.3f} ps")
    return lines


# ----------------------------------------------------------------------------
# Full-size targets
# ----------------------------------------------------------------------------
CAL_CLOCK_MARGIN = 1_000
CENTER_LIMIT_PS = 1.5
RMS_LIMIT_PS = 10.0
RMS_COUNT = 10_000
RATE_LIMIT_CLOCKS = 18
RATE_COUNT = 200


def target_cal(case, model, seen_records, seen_beats):
    worst = center_errors(model, seen_beats)
    writes = [index for index, command in enumerate(case.commands)
              if command.kind == "write" and int(command.args[0], 0) == 0x008
              and int(command.args[1], 0) & 0x8]
    cal_ends = [record[-1][0] for record in seen_records if record[0][1] >> 60 == rec.REC_CAL]
    if len(worst) != 3 or len(cal_ends) != 3 or not writes:
        return "calibration records of three lines not seen", False
    start = model.access_cycles[writes[0]]
    clocks = cal_ends[-1] - start
    budget = (1 << case.hits_log2) + CAL_CLOCK_MARGIN
    error = max(worst.values())
    figure = (f"largest bin-center error {error:.3f} ps, finished {clocks} clocks after CAL_START"
              f" (requirement {CENTER_LIMIT_PS} ps and {budget} clocks)")
    return figure, error <= CENTER_LIMIT_PS and clocks <= budget


def target_rms(case, model, seen_records, seen_beats):
    errors = interval_errors(model, seen_beats)
    if not errors:
        return "no measurement records", False
    rms = math.sqrt(sum(e * e for e in errors) / len(errors)) / 1000.0
    figure = f"rms error {rms:.3f} ps over {len(errors)} intervals (requirement {RMS_LIMIT_PS} ps over {RMS_COUNT})"
    return figure, rms <= RMS_LIMIT_PS and len(errors) >= RMS_COUNT


def target_coarse(case, model, seen_records, seen_beats):
    """The count is exact when the value matches the model and lies within half a clock of the truth."""
    measured = [(expected, seen) for expected, seen in zip(model.records, seen_beats)
                if expected.truth is not None and len(seen) == 2]
    if not measured:
        return "no measurement record", False
    expected, seen = measured[0]
    fields = rec.decode_header(seen[0])
    value = rec.signed64(seen[1])
    clocks = round(expected.truth / model.period)
    if clocks < 1 << case.coarse_w:
        error = (value - expected.truth) / 1000.0
        good = seen == expected.beats and fields["flags"] == 0 and abs(error) * 1000.0 < model.period / 2
        figure = (f"{clocks} clocks measured as {value} fs, error {error:.3f} ps,"
                  f" flags {rec.flag_text(fields['flags'])} (requirement exact count, no error)")
    else:
        good = seen == expected.beats and fields["code"] == rec.ERR_RANGE
        figure = (f"{clocks} clocks gave code {fields['code']} flags {rec.flag_text(fields['flags'])}"
                  f" (requirement range error, code {rec.ERR_RANGE})")
    return figure, good


def target_throughput(case, model, seen_records, seen_beats):
    cycles = [record[0][0] for record in seen_records if record[0][1] >> 60 == rec.REC_MEAS]
    if len(cycles) < RATE_COUNT:
        return f"{len(cycles)} measurement records", False
    clocks = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
    rate = 1e15 / (clocks * model.period) / 1e6
    figure = (f"{clocks:.3f} clocks per record, {rate:.2f} M/s over {len(cycles)} records"
              f" (requirement {RATE_LIMIT_CLOCKS} clocks, 20 M/s over {RATE_COUNT})")
    return figure, clocks <= RATE_LIMIT_CLOCKS


TARGETS = {"cal": target_cal, "rms": target_rms, "coarse": target_coarse, "throughput": target_throughput}


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="check a top-level run against the model")
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--metrics", action="store_true", help="print accuracy against the line truth")
    parser.add_argument("--warnings", action="store_true", help="print the model's timing warnings")
    parser.add_argument("--target", choices=sorted(TARGETS), help="print the figure of a full-size target")
    args = parser.parse_args()

    name = os.path.basename(args.case).rsplit(".", 1)[0]
    try:
        case = read_case(args.case)
        out = read_output(args.out)
    except (OSError, ValueError) as error:
        print(f"FAIL {name}: {error}")
        return 1

    seen_records, partial = split_records(out.beats)
    seen_beats = [[data for _, data in record] for record in seen_records]

    # Cases with stimulus whose values the specification leaves free are
    # checked by invariants, and exactly only for the jobs they name.
    model = predict(case, out)
    outline = f"{len(model.records)} records"
    if check_invariants.OPTION in case.options:
        report, outline = check_invariants.check(case, out, model)
        partial = []
    else:
        report = compare(model, seen_records)

    value_problems, judged, (windowed, values) = check_values(case, model, out)
    problems = [f"testbench: {text}" for text in out.errors if text not in judged]
    if out.done is None:
        problems.append("no 'done' line, the run did not reach its end")
    problems += value_problems
    problems += check_read_cycles(case, model, out)
    problems += check_meta(case, out)
    if partial:
        report.append(f"{len(partial)} beats after the last tlast, first in cycle {partial[0][0]}")

    if args.warnings:
        for text in model.warnings:
            print(f"note {name}: {text}")
    if args.metrics:
        for text in metrics(model, seen_beats):
            print(f"metric {name}: {text}")
    target_failed = False
    if args.target:
        figure, good = TARGETS[args.target](case, model, seen_records, seen_beats)
        if problems or report:
            figure += ", records differ from the model"
            good = False
        print(f"TARGET {args.target}: {figure} {'PASS' if good else 'FAIL'}")
        target_failed = not good

    if problems or report:
        print(f"FAIL {name}: {windowed} of {values} reads and irq samples in a statistics event window")
        for text in problems[:5]:
            print(f"  {text}")
        for text in report:
            print(text)
        return 1
    print(f"PASS {name}: {outline}, {windowed} of {values} reads and irq samples"
          f" in a statistics event window")
    return 1 if target_failed else 0


if __name__ == "__main__":
    sys.exit(main())
