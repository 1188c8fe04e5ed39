#!/usr/bin/env python3
# ============================================================================
# targets.py : figures of the timing generator targets from a case log
# ============================================================================

import argparse
import math
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CHECKER = ROOT / "dv" / "tg" / "model" / "check.py"

PERIOD_FS = 2_777_778
MACRO_DELAY_FS = 1_000_000
STEP_FS = PERIOD_FS / 256

# Targets
RATE_RESULTS_PER_CLOCK = 1.0
CAL_SPREAD_STEPS = 2.5
CAL_CLOCKS_MAX = 65_536
CHANNELS_PER_INSTANCE = 48

ADDR_CTRL = 0x0004
CTRL_START = 0x2
CH_C0 = 4
ACT_OPEN = 1

# Words per line of each log item
LOG_WORDS = {
    "apb": 9, "take": 4, "start": 2, "rst": 4, "ret": 8, "ev": 7, "ref": 5,
    "res": 5, "fix": 4, "irq": 4, "edge": 5, "end": 2,
}


class LogError(Exception):
    pass


# ----------------------------------------------------------------------------
# Log
# ----------------------------------------------------------------------------
def read_log(path):
    """Returns the log items as lists of words, every line checked."""
    if not path.exists():
        raise LogError(f"no log {path}")
    items = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "fail":
            raise LogError(f"log line {number}: {line.strip()}")
        if LOG_WORDS.get(words[0]) != len(words):
            raise LogError(f"log line {number} not understood: {line.strip()}")
        items.append(words)
    if not items or items[-1][0] != "end":
        raise LogError("log does not end with an end line")
    return items


def number(word):
    return int(word, 0)


def edges_with_events(items):
    """Pairs every edge line with the ev or ref line before it."""
    pairs = []
    previous = None
    for words in items:
        if words[0] == "edge":
            if previous is None:
                raise LogError("edge line without its event")
            instance, pin, chan, time_fs = (number(word) for word in words[1:])
            if previous[0] == "ev":
                expected = (number(previous[1]), number(previous[3]), number(previous[4]))
            else:
                expected = (number(previous[1]), -1, 0)
            if (instance, pin, chan) != expected:
                raise LogError(f"edge line {' '.join(words)} does not match {' '.join(previous)}")
            pairs.append((previous, time_fs))
            previous = None
        elif words[0] in ("ev", "ref"):
            if previous is not None:
                raise LogError(f"event without its edge line: {' '.join(previous)}")
            previous = words
    if previous is not None:
        raise LogError(f"event without its edge line: {' '.join(previous)}")
    return pairs


# ----------------------------------------------------------------------------
# Rate: one result per clock and per vector, no error result
# ----------------------------------------------------------------------------
def target_rate(case, log):
    items = read_log(log)
    figures = []
    ok = True
    instances = sorted({number(words[1]) for words in items if words[0] in ("take", "res")})
    if not instances:
        return "no vectors and no results", False
    for instance in instances:
        takes = [words for words in items if words[0] == "take" and number(words[1]) == instance]
        results = [words for words in items if words[0] == "res" and number(words[1]) == instance]
        if not results:
            figures.append(f"instance {instance}: no result for {len(takes)} vectors")
            ok = False
            continue
        cycles = [number(words[2]) for words in results]
        span = cycles[-1] - cycles[0] + 1
        rate = len(results) / span
        errors = sum(1 for words in results if number(words[3]) >> 31)
        out_of_order = sum(1 for index, words in enumerate(results)
                           if (number(words[3]) >> 16) & 0x7FFF != index % 32768)
        lasts = [index for index, words in enumerate(results) if number(words[4])]
        figures.append(f"instance {instance}: {rate:.3f} results per clock, "
                       f"{len(results)} results for {len(takes)} vectors, "
                       f"{errors} error results, {out_of_order} out of sequence")
        if (rate != RATE_RESULTS_PER_CLOCK or len(results) != len(takes) or errors
                or out_of_order or lasts != [len(results) - 1]):
            ok = False
    return "; ".join(figures), ok


# ----------------------------------------------------------------------------
# Events: the checker's verdict and the events it compared
# ----------------------------------------------------------------------------
def target_events(case, log):
    items = read_log(log)
    events = sum(1 for words in items if words[0] == "ev")
    references = sum(1 for words in items if words[0] == "ref")
    if not CHECKER.exists():
        return f"missing checker {CHECKER.relative_to(ROOT)}", False
    check = subprocess.run([sys.executable, str(CHECKER), str(case), str(log)], cwd=ROOT,
                           capture_output=True, text=True)
    verdict = {0: "bit-exact", 1: "differences", 2: "malformed"}.get(check.returncode,
                                                                     f"exit {check.returncode}")
    if check.returncode != 0:
        lines = [line for line in (check.stdout + check.stderr).splitlines() if line.strip()]
        if lines:
            print(lines[0])
    figure = f"checker {verdict} over {events} pin events and {references} reference events"
    return figure, check.returncode == 0 and events > 0


# ----------------------------------------------------------------------------
# Calibration: spread of equal programmed times, calibration clocks
# ----------------------------------------------------------------------------
def calibrations(items):
    """(instance, start cycle, end cycle) of every calibration, from the fixture route."""
    starts = {}
    for words in items:
        if words[0] == "start":
            for instance in (0, 1):
                starts.setdefault(instance, []).append(number(words[1]))
        elif (words[0] == "apb" and words[3] == "W" and number(words[4]) == ADDR_CTRL
              and number(words[5]) & CTRL_START and number(words[6]) & 1
              and number(words[8]) == 0):
            starts.setdefault(number(words[1]), []).append(number(words[2]))
    spans = []
    opened = {}
    for words in items:
        if words[0] != "fix":
            continue
        instance, cycle, route = (number(word) for word in words[1:])
        if route != 0 and instance not in opened:
            earlier = [start for start in starts.get(instance, []) if start < cycle]
            if not earlier:
                raise LogError(f"fixture of instance {instance} switched in cycle {cycle} "
                               "without a start")
            opened[instance] = max(earlier)
        elif route == 0 and instance in opened:
            spans.append((instance, opened.pop(instance), cycle))
    if opened:
        raise LogError("a calibration did not end before the last cycle")
    return spans


def target_cal(case, log):
    items = read_log(log)
    spans = calibrations(items)
    if not spans:
        return "no calibration in the log", False
    clocks = max(end - start for _, start, end in spans)
    calibrated = sorted({instance for instance, _, _ in spans})
    after = max(end for _, _, end in spans)

    # Drive edges, strobes and window closings of the run after calibration
    phases = []
    channels = set()
    for words, time_fs in edges_with_events(items):
        if words[0] != "ev" or number(words[2]) <= after:
            continue
        instance, pin, chan, action = (number(words[index]) for index in (1, 3, 4, 6))
        if instance not in calibrated or (chan == CH_C0 and action == ACT_OPEN):
            continue
        phases.append((time_fs - MACRO_DELAY_FS) % PERIOD_FS)
        channels.add((instance, pin, chan))
    if not phases:
        return f"calibration {clocks} clocks, no edge after it", False

    # Every edge is programmed to the same fraction of T, so the residuals
    # are taken around the circular mean of the phases.
    angles = [2 * math.pi * phase / PERIOD_FS for phase in phases]
    center = math.atan2(sum(math.sin(angle) for angle in angles),
                        sum(math.cos(angle) for angle in angles)) * PERIOD_FS / (2 * math.pi)
    residuals = [(phase - center + PERIOD_FS / 2) % PERIOD_FS - PERIOD_FS / 2 for phase in phases]
    spread_fs = max(residuals) - min(residuals)
    spread_steps = spread_fs / STEP_FS
    covered = [sum(1 for channel in channels if channel[0] == instance) for instance in calibrated]

    figure = (f"spread {spread_steps:.2f} steps ({spread_fs / 1000:.1f} ps) over {len(phases)} edges "
              f"of {' + '.join(str(count) for count in covered)} channels, "
              f"calibration {clocks} clocks")
    ok = (spread_steps <= CAL_SPREAD_STEPS and clocks <= CAL_CLOCKS_MAX
          and all(count == CHANNELS_PER_INSTANCE for count in covered))
    return figure, ok


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
TARGETS = {"rate": target_rate, "events": target_events, "cal": target_cal}


def main():
    parser = argparse.ArgumentParser(description="Figure of one timing generator target.")
    parser.add_argument("target", choices=sorted(TARGETS))
    parser.add_argument("case", type=Path)
    parser.add_argument("log", type=Path)
    args = parser.parse_args()
    try:
        figure, ok = TARGETS[args.target](args.case.resolve(), args.log.resolve())
    except (LogError, ValueError, OSError) as error:
        figure, ok = f"no figure: {error}", False
    print(f"TARGET tg-{args.target}: {figure} {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
