#!/usr/bin/env python3
# ============================================================================
# check_system.py : sequencer and generator logs against both models
# ============================================================================
"""Usage: check_system.py CASE PS_LOG TG_LOG [--work DIR]

Prints PASS or FAIL with the case name and exits 0 on a pass, 1 on a
difference, 2 when the case or a log cannot be read or a model cannot
predict the case.
"""

import argparse
import importlib.util
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TG_MODEL = ROOT / "dv" / "tg" / "model"
PS_MODEL = ROOT / "dv" / "ps" / "model"
sys.path.insert(0, str(TG_MODEL))
sys.path.insert(0, str(PS_MODEL))

import ps_model  # noqa: E402
import tg_case  # noqa: E402
import tg_model  # noqa: E402


def load_tg_check():
    """The timing generator's log comparisons, under a name of their own."""
    spec = importlib.util.spec_from_file_location("tg_check", TG_MODEL / "check.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


tg_check = load_tg_check()

INSTANCE = 0
SHOWN = 20
FRAC = 16
TRIG_BIT = 1 << 31
CAPTURE = 0x4000
LINE_SHIFT = 40
FAIL_SHIFT = 52
KIND_SHIFT = 60
VECTOR_MASK = (1 << 40) - 1
TG_KINDS = {"skew", "device", "jitter", "reset", "apb", "start", "drop", "spurious"}


class CaseProblem(Exception):
    """A case or log that cannot be checked."""


# ----------------------------------------------------------------------------
# Case
# ----------------------------------------------------------------------------
class SystemCase:
    """Lines of a system case: the sequencer's, the TG's and the expectations."""

    def __init__(self, path):
        self.path = Path(path)
        self.name = self.path.stem
        self.cycles = None
        self.seed = 1
        self.tg_lines = []
        self.expects = []
        for line_no, text in enumerate(self.path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("#expect"):
                self.expects.append((line_no, stripped.split("#", 2)[1].split()[1:]))
                continue
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            if words[0] == "cycles":
                self.cycles = int(words[1], 0)
            elif words[0] == "seed":
                self.seed = int(words[1], 0)
            elif words[0] == "tg":
                if len(words) < 2 or words[1] not in TG_KINDS:
                    raise CaseProblem(f"case line {line_no}: tg line not used here")
                self.tg_lines.append(" ".join(words[1:]))
        if self.cycles is None:
            raise CaseProblem("case has no cycles line")


def offers(trace):
    """(cycle, word) of every vector taken, with the cycle its offer began.

    The sequencer holds a vector valid until it is taken, so an offer starts
    in the first valid cycle after the take before it.
    """
    valid = trace.levels["valid"]
    result = []
    previous = -1
    for cycle, word in sorted(trace.takes.items()):
        first = previous + 1
        while first < cycle and not valid[first]:
            first += 1
        result.append((first, word))
        previous = cycle
    return result


def tg_case_of(case, trace, work):
    """The TG case of the run: the case's TG lines and the sequencer's vector stream."""
    lines = [f"cycles {case.cycles}", f"seed {case.seed}"] + case.tg_lines
    lines += [f"vec {INSTANCE} {cycle} 0x{word:08x}" for cycle, word in offers(trace)]
    path = Path(work) / f"{case.name}.tg.case"
    path.write_text("\n".join(lines) + "\n")
    return tg_case.parse_case(str(path))


# ----------------------------------------------------------------------------
# Timing generator: events, results, registers and trigger pulses
# ----------------------------------------------------------------------------
def check_tg(case, log, trig_seen, diffs):
    instance = tg_model.Instance(INSTANCE, case, log)
    out = instance.run()
    found = []
    tg_check.compare_keyed("take", INSTANCE, out.take, log.of("take", INSTANCE), 1, found,
                           hex_fields=(0,))
    tg_check.compare_keyed("ev", INSTANCE, out.ev, log.of("ev", INSTANCE), 3, found)
    tg_check.compare_keyed("ref", INSTANCE, out.ref, log.of("ref", INSTANCE), 1, found)
    tg_check.compare_keyed("res", INSTANCE, out.res, log.of("res", INSTANCE), 1, found,
                           hex_fields=(0,))
    tg_check.compare_keyed("fix", INSTANCE, out.fix, log.of("fix", INSTANCE), 1, found)
    tg_check.compare_keyed("irq", INSTANCE, out.irq, log.of("irq", INSTANCE), 1, found)
    tg_check.compare_apb(INSTANCE, out, [item for item in log.apb if item.instance == INSTANCE],
                         found)
    tg_check.compare_edges(case, log, INSTANCE, found)
    for cycle, kind, _, expected, seen in found:
        diffs.append((cycle, f"tg model: {kind}: expected {expected}, seen {seen}"))

    # A TRIG vector pulses in the cycle of the integer part of its t0
    words = [word for _, word in out.take]
    expected = sorted(t0 >> FRAC for _, seq, t0 in instance.issued
                      if seq < len(words) and words[seq] & TRIG_BIT)
    for cycle in sorted(set(expected) - set(trig_seen)):
        diffs.append((cycle, "trig_o low in the start cycle of a TRIG vector"))
    for cycle in sorted(set(trig_seen) - set(expected)):
        diffs.append((cycle, "trig_o high in a cycle without a TRIG vector's start"))
    return expected


# ----------------------------------------------------------------------------
# Pattern sequencer: program flow, verdicts, counts and capture
# ----------------------------------------------------------------------------
def check_ps(case_path, trace, end, diffs):
    info = ps_model.CaseInfo(case_path)
    model = ps_model.InstanceModel(INSTANCE, info, trace, end)
    model.simulate()
    for cycle, text in model.differences:
        diffs.append((cycle, f"ps model: {text}"))


# ----------------------------------------------------------------------------
# Expectations of the case, worked out by hand from the specifications
# ----------------------------------------------------------------------------
def last_reads(trace):
    """{address: (cycle, rdata)} of the last read of each address without PSLVERR."""
    reads = {}
    for cycle, kind, addr, _, _, rdata, err in trace.apb:
        if kind == "R" and not err:
            reads[addr] = (cycle, rdata)
    return reads


def tg_last_reads(log):
    reads = {}
    for item in log.apb:
        if item.instance == INSTANCE and not item.write and not item.err:
            reads[item.addr] = (item.cycle, item.rdata)
    return reads


def check_expects(case, trace, tg_log, trig_seen, diffs):
    takes = [word for _, word in sorted(trace.takes.items())]
    reads = last_reads(trace)
    tg_reads = tg_last_reads(tg_log)
    pad = None

    def number(text):
        return int(text, 0)

    def read_value(table, addr, where):
        if addr not in table:
            diffs.append((0, f"expect line {where}: no read of 0x{addr:04x}"))
            return None
        return table[addr]

    for line_no, words in case.expects:
        kind, args = words[0], words[1:]
        try:
            if kind == "pad":
                pad = number(args[0])
            elif kind == "taken":
                word, count = number(args[0]), number(args[1])
                seen = takes.count(word)
                if seen != count:
                    diffs.append((0, f"expect line {line_no}: vector 0x{word:08x} taken {seen} "
                                     f"times, expected {count}"))
            elif kind == "after":
                marker, wanted = number(args[0]), [number(arg) for arg in args[1:]]
                if marker not in takes:
                    diffs.append((0, f"expect line {line_no}: vector 0x{marker:08x} never taken"))
                    continue
                rest = takes[len(takes) - takes[::-1].index(marker):]
                while rest and pad is not None and rest[0] == pad:
                    rest = rest[1:]
                if rest != wanted:
                    diffs.append((0, f"expect line {line_no}: after 0x{marker:08x} "
                                     f"{' '.join(f'0x{w:08x}' for w in rest)}, expected "
                                     f"{' '.join(f'0x{w:08x}' for w in wanted)}"))
            elif kind == "trigs":
                count = number(args[0])
                if len(trig_seen) != count:
                    diffs.append((0, f"expect line {line_no}: {len(trig_seen)} trigger pulses, "
                                     f"expected {count}"))
            elif kind in ("read", "tgread"):
                addr, value = number(args[0]), number(args[1])
                seen = read_value(reads if kind == "read" else tg_reads, addr, line_no)
                if seen is not None and seen[1] != value:
                    diffs.append((seen[0], f"expect line {line_no}: {kind} of 0x{addr:04x} "
                                           f"0x{seen[1]:08x}, expected 0x{value:08x}"))
            elif kind == "capture":
                entry, vector = number(args[0]), args[1]
                line, fail, what = number(args[2]), number(args[3]), number(args[4])
                low = read_value(reads, CAPTURE + 8 * entry, line_no)
                high = read_value(reads, CAPTURE + 8 * entry + 4, line_no)
                if low is None or high is None:
                    continue
                value = high[1] << 32 | low[1]
                fields = (value >> LINE_SHIFT & 0xFFF, value >> FAIL_SHIFT & 0xFF,
                          value >> KIND_SHIFT & 0x3)
                wrong = fields != (line, fail, what)
                if vector != "-" and value & VECTOR_MASK != number(vector):
                    wrong = True
                if wrong:
                    diffs.append((high[0], f"expect line {line_no}: capture {entry} vector "
                                           f"{value & VECTOR_MASK} line {fields[0]} fail "
                                           f"0x{fields[1]:02x} kind {fields[2]}, expected "
                                           f"vector {vector} line {line} fail 0x{fail:02x} "
                                           f"kind {what}"))
            else:
                raise CaseProblem(f"expect line {line_no}: unknown expectation {kind}")
        except (IndexError, ValueError):
            raise CaseProblem(f"expect line {line_no}: cannot parse {' '.join(words)}")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def trig_cycles(path):
    cycles = []
    for text in Path(path).read_text().splitlines():
        words = text.split()
        if len(words) == 3 and words[0] == "trig" and int(words[1]) == INSTANCE:
            cycles.append(int(words[2]))
    return cycles


def check(case_path, ps_log, tg_log_path, work):
    case = SystemCase(case_path)
    traces, end = ps_model.read_log(ps_log)
    if end < case.cycles:
        raise CaseProblem(f"{ps_log}: ends in cycle {end}, the case runs to {case.cycles}")
    tg_log = tg_case.parse_log(tg_log_path)
    if tg_log.end is None or tg_log.end < case.cycles:
        raise CaseProblem(f"{tg_log_path}: no end line or ends early")
    trig_seen = trig_cycles(ps_log)
    diffs = []
    check_tg(tg_case_of(case, traces[INSTANCE], work), tg_log, trig_seen, diffs)
    check_ps(case_path, traces[INSTANCE], end, diffs)
    check_expects(case, traces[INSTANCE], tg_log, trig_seen, diffs)
    return case.name, sorted(diffs, key=lambda diff: diff[0])


def main():
    parser = argparse.ArgumentParser(description="Check a sequencer and generator case.")
    parser.add_argument("case")
    parser.add_argument("ps_log")
    parser.add_argument("tg_log")
    parser.add_argument("--work", default=".", help="folder for the derived TG case")
    args = parser.parse_args()
    name = Path(args.case).stem
    try:
        name, diffs = check(args.case, args.ps_log, args.tg_log, args.work)
    except (OSError, CaseProblem, ps_model.CaseError, tg_case.FormatError,
            tg_model.ModelError) as error:
        print(f"FAIL {name}")
        print(f"  cannot check: {error}")
        return 2
    if not diffs:
        print(f"PASS {name}")
        return 0
    print(f"FAIL {name}: {len(diffs)} differences, first in cycle {diffs[0][0]}: {diffs[0][1]}")
    for cycle, text in diffs[:SHOWN]:
        print(f"  cycle {cycle}: {text}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
