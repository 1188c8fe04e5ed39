#!/usr/bin/env python3
# ============================================================================
# check.py : compare a timing generator log with the reference model
# ============================================================================
"""Usage: check.py CASE LOG

Prints PASS or FAIL with the case name and exits 0 on a pass, 1 on a
difference, 2 when the case or log cannot be read or the model cannot
predict the case.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tg_case import FormatError, parse_case, parse_log  # noqa: E402
from tg_model import TRIG_HIGH, ModelError, predict  # noqa: E402

SHOWN = 20
PERIOD_FS = 2_777_778
MACRO_DELAY_FS = 1_000_000
EDGE_TOLERANCE_FS = 1


# ----------------------------------------------------------------------------
# Differences
# ----------------------------------------------------------------------------
def keyed(items, key_len):
    """{key: rest} of tuples whose first key_len fields are the key, with duplicates."""
    table = {}
    duplicates = []
    for item in items:
        key, rest = tuple(item[:key_len]), tuple(item[key_len:])
        if key in table:
            duplicates.append((key, rest))
        else:
            table[key] = rest
    return table, duplicates


def text(values):
    if values is None:
        return "-"
    return " ".join(str(value) for value in values)


def compare_keyed(kind, instance, expected, seen, key_len, diffs, hex_fields=()):
    def show(values):
        if values is None:
            return "-"
        return " ".join(f"0x{v:08x}" if n in hex_fields else str(v) for n, v in enumerate(values))

    want, _ = keyed(expected, key_len)
    got, duplicates = keyed(seen, key_len)
    for key, rest in duplicates:
        diffs.append((key[0], kind, instance, "duplicate " + text(key[1:]), show(rest)))
    for key in sorted(set(want) | set(got)):
        if want.get(key) != got.get(key):
            where = text(key[1:])
            label = f"{kind} {where}".rstrip()
            diffs.append((key[0], label, instance, show(want.get(key)), show(got.get(key))))


def compare_apb(instance, prediction, log_apb, diffs):
    for expect, item in zip(prediction.apb, log_apb):
        label = f"apb {'W' if item.write else 'R'} 0x{item.addr:04x}"
        if expect.stimulus.startswith("mismatch"):
            diffs.append((item.cycle, "apb stimulus", instance, expect.stimulus[9:],
                          f"{'W' if item.write else 'R'} 0x{item.addr:04x} 0x{item.wdata:08x} "
                          f"{item.strb}"))
        if expect.cycle is not None and item.cycle != expect.cycle:
            diffs.append((item.cycle, label + " cycle", instance, expect.cycle, item.cycle))
        if expect.earliest is not None and item.cycle < expect.earliest:
            diffs.append((item.cycle, label + " cycle", instance, f">= {expect.earliest}",
                          item.cycle))
        if expect.err is None:
            diffs.append((item.cycle, label, instance, "no completion in reset", f"err {item.err}"))
            continue
        if item.err != expect.err:
            diffs.append((item.cycle, label + " err", instance, expect.err, item.err))
        elif expect.rdata is not None and (item.rdata ^ expect.rdata) & expect.rmask:
            diffs.append((item.cycle, label + " rdata", instance,
                          f"0x{expect.rdata & expect.rmask:08x}/0x{expect.rmask:08x}",
                          f"0x{item.rdata:08x}"))
    for earliest, stimulus in prediction.missing_apb:
        diffs.append((earliest, "apb missing", instance, stimulus, "-"))


def compare_edges(case, log, instance, diffs):
    """The testbench's edge times against its own event lines (macro contract)."""
    events = {}
    for _, cycle, pin, chan, code, _ in sorted(item for item in log.ev if item[0] == instance):
        events.setdefault((pin, chan), []).append((cycle, code))
    for _, cycle, code, _ in sorted(item for item in log.ref if item[0] == instance):
        events.setdefault((-1, None), []).append((cycle, code))
    edges = {}
    for _, pin, chan, fs in (item for item in log.edge if item[0] == instance):
        edges.setdefault((pin, None if pin == -1 else chan), []).append(fs)
    for key in sorted(set(events) | set(edges), key=str):
        fired, times = events.get(key, []), edges.get(key, [])
        if len(fired) != len(times):
            diffs.append((fired[0][0] if fired else 0, f"edge count pin {key[0]} ch {key[1]}",
                          instance, len(fired), len(times)))
            continue
        skew = 0 if key[0] == -1 else case.skew.get((instance, key[0], key[1]), 0)
        for (cycle, code), fs in zip(fired, times):
            want = cycle * PERIOD_FS + code * PERIOD_FS / 256 + MACRO_DELAY_FS + skew
            if abs(fs - want) > EDGE_TOLERANCE_FS:
                diffs.append((cycle, f"edge pin {key[0]} ch {key[1]}", instance, round(want), fs))
                break


def check(case, log):
    predictions = predict(case, log)
    diffs = [(0, "testbench fail", "-", "-", text) for text in log.fail]
    for instance, prediction in predictions.items():
        compare_keyed("take", instance, prediction.take, log.of("take", instance), 1, diffs,
                      hex_fields=(0,))
        compare_keyed("ev", instance, prediction.ev, log.of("ev", instance), 3, diffs)
        compare_keyed("ref", instance, prediction.ref, log.of("ref", instance), 1, diffs)
        compare_keyed("res", instance, prediction.res, log.of("res", instance), 1, diffs,
                      hex_fields=(0,))
        compare_keyed("trig", instance, prediction.trig,
                      [(cycle, TRIG_HIGH) for (cycle,) in log.of("trig", instance)], 1, diffs)
        compare_keyed("fix", instance, prediction.fix, log.of("fix", instance), 1, diffs)
        compare_keyed("irq", instance, prediction.irq, log.of("irq", instance), 1, diffs)
        compare_apb(instance, prediction,
                    [item for item in log.apb if item.instance == instance], diffs)
        compare_edges(case, log, instance, diffs)
    diffs.sort(key=lambda diff: (diff[0], diff[2], diff[1]))
    return diffs


def main(argv):
    if len(argv) != 3:
        print("usage: check.py CASE LOG", file=sys.stderr)
        return 2
    name = os.path.splitext(os.path.basename(argv[1]))[0]
    try:
        case = parse_case(argv[1])
        log = parse_log(argv[2])
        if log.end is None:
            raise FormatError(f"{argv[2]}: no end line, the log is truncated")
        if log.end < case.cycles:
            raise FormatError(f"{argv[2]}: ends in cycle {log.end}, the case runs to {case.cycles}")
        diffs = check(case, log)
    except (OSError, FormatError, ModelError) as error:
        print(f"FAIL {name}")
        print(f"  cannot check: {error}")
        return 2
    if not diffs:
        print(f"PASS {name}")
        return 0
    print(f"FAIL {name}")
    print(f"  {len(diffs)} differences, first {min(len(diffs), SHOWN)}:")
    print(f"  {'cycle':>9}  {'instance':<8}  {'kind':<28}  {'expected':<24}  seen")
    for cycle, kind, instance, expected, seen in diffs[:SHOWN]:
        print(f"  {cycle:>9}  {instance:<8}  {kind:<28}  {str(expected):<24}  {seen}")
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
