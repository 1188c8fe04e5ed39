#!/usr/bin/env python3
# ============================================================================
# check_tg.py : issue and result rules of the TG model in a PS log
# ============================================================================

import bisect
import sys
from collections import defaultdict
from pathlib import Path

INSTANCES = 2
SETS = 64
PINS = 8
FRAC = 16
PERIOD_T = 1 << FRAC
LEAD = 6
FIFO_DEPTH = 16
ISSUE_DELAY = 3
FLIGHT_DEPTH = 32
DRAIN_CYCLES = 8
INJECT_DELAY = 3
SEQ_MASK = (1 << 15) - 1
END_BIT = 1 << 30
TRIG_BIT = 1 << 31
ERROR_BIT = 1 << 31
COMPARE_CODES = (2, 3, 4)
NEVER = 1 << 62
MAX_REPORTED = 20


class Malformed(Exception):
    pass


def number(text):
    return int(text.replace("_", ""), 0)


# ----------------------------------------------------------------------------
# Case: the settings of the TG and device models
# ----------------------------------------------------------------------------
class Settings:
    def __init__(self):
        self.period = [PERIOD_T] * SETS
        self.latency = (6, 18, 0)
        self.ready_percent = 100
        self.holds = []
        self.errors = defaultdict(int)
        self.fail_at = {}
        self.rate = 0
        self.status = []


def read_case(path):
    settings = [Settings() for _ in range(INSTANCES)]
    for line_no, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words or not words[0].startswith(("tg_", "dev_")):
            continue
        try:
            values = [number(word) for word in words[1:]]
            model = settings[values[0]]
            kind = words[0]
            if kind == "tg_period":
                model.period[values[1]] = values[2]
            elif kind == "tg_latency":
                model.latency = tuple(values[1:4])
            elif kind == "tg_ready":
                model.ready_percent = values[1]
            elif kind == "tg_hold":
                model.holds.append((values[1], values[1] + values[2]))
            elif kind == "tg_error":
                model.errors[values[1]] += 1
            elif kind == "dev_fail":
                model.fail_at[values[1]] = values[2]
            elif kind == "dev_rate":
                model.rate = values[1]
            elif kind == "dev_status":
                model.status.append(tuple(values[1:4]))
        except (ValueError, IndexError) as error:
            raise Malformed(f"case line {line_no}: {error}")
    return settings


# ----------------------------------------------------------------------------
# Log
# ----------------------------------------------------------------------------
class Trace:
    """Log lines of one instance, as (cycle, fields) lists by kind."""

    def __init__(self):
        self.lines = defaultdict(list)


def read_log(path):
    traces = [Trace() for _ in range(INSTANCES)]
    fails = []
    end = None
    for line_no, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "fail":
            fails.append(line)
            continue
        if words[0] == "end":
            end = int(words[1])
            continue
        try:
            instance, cycle = int(words[1]), int(words[2])
            traces[instance].lines[words[0]].append((cycle, words[3:]))
        except (ValueError, IndexError) as error:
            raise Malformed(f"log line {line_no}: {error}")
    if end is None:
        raise Malformed("log has no end line")
    return traces, fails, end


def pin_codes(word):
    return [(word >> (3 * pin)) & 7 for pin in range(PINS)]


def compared_mask(word):
    return sum(1 << pin for pin, code in enumerate(pin_codes(word)) if code in COMPARE_CODES)


# ----------------------------------------------------------------------------
# One run: from an arm to the next arm or the end of the log
# ----------------------------------------------------------------------------
def within(lines, first, last):
    return [(cycle, fields) for cycle, fields in lines if first <= cycle < last]


def expected_run(model, takes, start, aborts, stop, result_cycles):
    """Issue cycles, t0 and the first error of a run, from its takes and
    from the result cycles seen, which decide the vectors in flight."""
    issues = []
    t0 = (start + LEAD) << FRAC
    error = None
    for index in range(len(takes) + 1):
        cycle = (t0 >> FRAC) - LEAD + 1
        if cycle >= stop:
            break
        if index >= len(takes) or takes[index][0] > cycle - ISSUE_DELAY:
            error = (cycle, 0, "underrun", index)
            break
        word = takes[index][1]
        issues.append((cycle, index, word, t0))
        # Results leave in vector order, so their cycles are sorted
        in_flight = index - bisect.bisect_right(result_cycles, cycle, 0,
                                                min(index, len(result_cycles)))
        if in_flight >= FLIGHT_DEPTH:
            error = (cycle, 0, "flight", index)
            break
        t0 += model.period[(word >> 24) & 0x3F]
        if word & END_BIT:
            break
    candidates = [error] if error else []
    for cycle, index, _, _ in issues:
        if model.errors[index] > 0:
            candidates.append((cycle + INJECT_DELAY, 1, "inject", index))
    for cycle in aborts:
        if cycle > start:
            issued = sum(1 for issue in issues if issue[0] <= cycle)
            candidates.append((cycle, 2, "abort", issued))
    return issues, sorted(candidates)


def show_issue(issue):
    if issue is None:
        return "none"
    cycle, index, word, t0 = issue
    return f"vector {index} 0x{word:08x} in cycle {cycle} with t0 0x{t0:x}"


def fixed_fails(model, issues):
    counts = [0] * len(model.status)
    masks = []
    for _, index, word, _ in issues:
        compared = compared_mask(word)
        mask = model.fail_at.get(index, 0)
        for rule, (pin, tset, passes_at) in enumerate(model.status):
            if compared >> pin & 1 and tset in (-1, (word >> 24) & 0x3F):
                counts[rule] += 1
                if counts[rule] < passes_at:
                    mask |= 1 << pin
        masks.append(mask & compared)
    return masks


def check_run(instance, model, trace, arm, next_arm, report):
    def differ(cycle, text):
        report.append((cycle, f"instance {instance}: {text}"))

    lines = {kind: within(trace.lines[kind], arm, next_arm) for kind in
             ("vec", "tgstart", "tgerr", "tgabort", "tgreset", "issue", "res", "trig")}
    starts = [cycle for cycle, _ in lines["tgstart"]]
    if not starts:
        if lines["issue"] or lines["res"]:
            differ(arm, "issue or result without a start")
        return
    start = starts[0]
    takes = [(cycle, number(fields[0])) for cycle, fields in lines["vec"]]
    aborts = [cycle for cycle, _ in lines["tgabort"]]
    # A reset early in the cycle of the arm belongs to the run before
    resets = [cycle for cycle, _ in lines["tgreset"] if cycle > arm]
    stop = resets[0] if resets else next_arm

    results = [(cycle, number(fields[0]), int(fields[1])) for cycle, fields in lines["res"]]
    result_cycles = [cycle for cycle, result, _ in results if not result & ERROR_BIT]
    issues, candidates = expected_run(model, takes, start, aborts, stop, result_cycles)

    # Issues
    seen = [(cycle, int(fields[0]), number(fields[1]), number(fields[2]))
            for cycle, fields in lines["issue"]]
    logged_errors = [(cycle, fields[0], int(fields[1])) for cycle, fields in lines["tgerr"]]
    for _, kind, index in logged_errors:
        if kind == "inject":
            model.errors[index] -= 1
    first_error = logged_errors[0] if logged_errors else None
    horizon = first_error[0] if first_error else NEVER
    wanted = [issue for issue in issues if issue[0] <= horizon]
    for position in range(max(len(wanted), len(seen))):
        want = wanted[position] if position < len(wanted) else None
        got = seen[position] if position < len(seen) else None
        if want != got:
            differ((got or want)[0], f"issue expected {show_issue(want)}, seen {show_issue(got)}")
            break

    # First error, while the run lasts
    finals = [cycle for cycle, result, last in results if last and not result & ERROR_BIT]
    if finals:
        candidates = [candidate for candidate in candidates if candidate[0] <= finals[0]]
    if candidates:
        cycle, _, kind, index = candidates[0]
        if cycle < stop and (first_error is None or first_error != (cycle, kind, index)):
            differ(cycle, f"error expected {kind} of vector {index} in cycle {cycle}, "
                          f"seen {first_error}")
    elif first_error is not None and first_error[1] != "abort":
        differ(first_error[0], f"unexpected error {first_error}")

    # Results in vector order
    masks = fixed_fails(model, wanted)
    plain, compare, spread = model.latency
    last_cycle = None
    last_left = None
    for position, (issue_cycle, index, word, _) in enumerate(wanted):
        if position >= len(results):
            break
        cycle, result, last = results[position]
        if result & ERROR_BIT:
            break
        compared = compared_mask(word)
        latency = compare if compared else plain
        fail = result & 0xFF
        if (result >> 16) & SEQ_MASK != index & SEQ_MASK or (result >> 8) & 0xFF != compared:
            differ(cycle, f"result 0x{result:08x} for vector {index} word 0x{word:08x}")
        if fail & ~compared or fail & masks[position] != masks[position] or (
                model.rate == 0 and fail != masks[position]):
            differ(cycle, f"fail mask 0x{fail:02x} of vector {index}, fixed fails "
                          f"0x{masks[position]:02x}")
        if last != bool(word & END_BIT):
            differ(cycle, f"last flag {last} on vector {index}")
        early = issue_cycle + latency
        if last_cycle is not None:
            early = max(early, last_cycle + 1)
        on_time = cycle <= issue_cycle + latency + spread
        if cycle < early or not (on_time or cycle == last_cycle + 1):
            differ(cycle, f"result of vector {index} issued in {issue_cycle}")
        last_cycle = cycle
        if last:
            last_left = cycle

    # Abort: results through cycle a, then the error result
    count = sum(1 for _, result, _ in results if not result & ERROR_BIT)
    aborted = first_error is not None and (last_left is None or last_left > first_error[0])
    if aborted:
        abort = first_error[0] + 1
        if any(cycle > abort for cycle, result, _ in results if not result & ERROR_BIT):
            differ(abort, "result after the abort cycle")
        if count < len(wanted):
            issue_cycle, index, word, _ = wanted[count]
            latency = plain if not compared_mask(word) else compare
            earliest = max(issue_cycle + latency, (last_cycle + 1) if last_cycle else 0)
            if earliest <= abort:
                differ(abort, f"result of vector {index} missing before the abort")
        errors = [(cycle, result, last) for cycle, result, last in results if result & ERROR_BIT]
        want = [(abort + 1, ERROR_BIT | (count & SEQ_MASK) << 16, 1)]
        if last_left is not None:
            want = []
        if errors != want:
            differ(abort + 1, f"error result expected {want}, seen {errors}")
        states = [(cycle, fields[0]) for cycle, fields in within(trace.lines["tgstate"], abort,
                                                                 next_arm + 1)]
        if states[:2] != [(abort + 1, "DRAINING"), (abort + 1 + DRAIN_CYCLES, "IDLE")] \
                and stop == next_arm:
            differ(abort + 1, f"states after the abort {states[:2]}")
    elif stop == next_arm and wanted and wanted[-1][2] & END_BIT:
        if len(results) != len(wanted):
            differ(arm, f"{len(results)} results for {len(wanted)} vectors")
        elif last_left is not None:
            states = [(cycle, fields[0]) for cycle, fields in within(trace.lines["tgstate"],
                                                                     last_left, next_arm + 1)]
            if states[:1] != [(last_left + 1, "IDLE")]:
                differ(last_left + 1, f"state after the last result {states[:1]}")

    # Triggers in the cycle of t0
    limit = first_error[0] + 1 if aborted else NEVER
    want = [t0 >> FRAC for _, _, word, t0 in wanted if word & TRIG_BIT and t0 >> FRAC <= limit]
    got = [cycle for cycle, _ in lines["trig"]]
    if want != got:
        differ(start, f"trigger cycles expected {want[:8]}, seen {got[:8]}")

    # Ready from the level and the state
    check_ready(instance, model, trace, arm, next_arm, takes, seen, differ)


def check_ready(instance, model, trace, arm, next_arm, takes, issues, differ):
    ready = {}
    for cycle, fields in trace.lines["port"]:
        ready[cycle] = int(fields[1])
    states = {cycle: fields[0] for cycle, fields in trace.lines["tgstate"]}
    take_at = defaultdict(int)
    issue_at = defaultdict(int)
    for cycle, _ in takes:
        take_at[cycle] += 1
    for issue in issues:
        issue_at[issue[0]] += 1
    end_takes = {take[0] for take in takes if take[1] & END_BIT}
    end_taken = False
    state = "IDLE"
    value = 0
    level = 0
    for cycle in range(min(ready) if ready else arm, next_arm):
        value = ready.get(cycle, value)
        state = states.get(cycle, state)
        if cycle <= arm:
            continue
        if state == "DRAINING" or state == "IDLE":
            level = 0
        allowed = state in ("ARMED", "RUNNING") and level < FIFO_DEPTH and not end_taken and \
            not any(first <= cycle < after for first, after in model.holds)
        if value and not allowed:
            differ(cycle, f"ready with state {state}, level {level}")
            return
        if not value and allowed and model.ready_percent == 100:
            differ(cycle, f"not ready with state {state}, level {level}")
            return
        level += take_at[cycle] - issue_at[cycle]
        end_taken = end_taken or cycle in end_takes


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def check(case_path, log_path):
    settings = read_case(case_path)
    traces, fails, end = read_log(log_path)
    report = [(0, f"testbench {line}") for line in fails]
    for instance in range(INSTANCES):
        trace = traces[instance]
        arms = [cycle for cycle, _ in trace.lines["tgarm"]] + [end + 1]
        for arm, next_arm in zip(arms, arms[1:]):
            check_run(instance, settings[instance], trace, arm, next_arm, report)
    return report


def main():
    if len(sys.argv) != 3:
        print("usage: check_tg.py CASE LOG")
        return 2
    name = Path(sys.argv[1]).stem
    try:
        report = check(sys.argv[1], sys.argv[2])
    except (Malformed, OSError) as error:
        print(f"FAIL {name}: {error}")
        return 2
    if report:
        print(f"FAIL {name}: {len(report)} differences in the TG model")
        for cycle, text in sorted(report)[:MAX_REPORTED]:
            print(f"  cycle {cycle}: {text}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
