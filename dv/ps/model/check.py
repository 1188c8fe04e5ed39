#!/usr/bin/env python3
# ============================================================================
# check.py : pattern sequencer log against the reference model
# ============================================================================

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ps_model import MAX_DIFFERENCES, CaseError, evaluate  # noqa: E402

# Target figures
RATE_GAPS_MAX = 0
LATENCY_MAX = 4
CAPTURE_ENTRIES = 256


# ----------------------------------------------------------------------------
# One case
# ----------------------------------------------------------------------------
def check_one(case, log):
    name = Path(case).stem
    try:
        outcome = evaluate(case, log)
    except (CaseError, OSError) as error:
        print(f"FAIL {name}: {error}")
        return 2, None
    if outcome.differences:
        print(f"FAIL {name}: {len(outcome.differences)} differences, first in cycle "
              f"{outcome.differences[0][0]}")
        for cycle, text in outcome.differences[:MAX_DIFFERENCES]:
            print(f"  cycle {cycle}: {text}")
        return 1, outcome
    print(f"PASS {name}")
    return 0, outcome


# ----------------------------------------------------------------------------
# Targets over several cases
# ----------------------------------------------------------------------------
def target_rate(outcomes):
    gaps = cycles = vectors = 0
    for outcome in outcomes:
        one, two, three = outcome.rate_gaps()
        gaps, cycles, vectors = gaps + one, cycles + two, vectors + three
    print(f"target-ps-rate: {gaps} cycles without a vector while ready, over {cycles} cycles "
          f"and {vectors} vectors from first vector to END (target {RATE_GAPS_MAX})")
    return gaps <= RATE_GAPS_MAX and cycles > 0


def target_latency(outcomes):
    found = []
    for outcome in outcomes:
        found.extend(outcome.latencies())
    if not found:
        print("target-ps-latency: no decision measured")
        return False
    print(f"target-ps-latency: decision to next vector {max(found)} clocks at most, "
          f"{min(found)} at least, over {len(found)} decisions (target {LATENCY_MAX})")
    return max(found) <= LATENCY_MAX


def target_fail(outcomes):
    total = {"results": 0, "longest": 0, "failing": 0, "captured": 0, "matched": 0,
             "counted": 0}
    for outcome in outcomes:
        for key, value in outcome.fail_figures().items():
            total[key] = max(total[key], value) if key == "longest" else total[key] + value
    print(f"target-ps-fail: {total['failing']} of {total['results']} results failing, "
          f"longest run of one result per clock {total['longest']}, FAIL_COUNT "
          f"{total['counted']}, {total['matched']} of {total['captured']} capture halves "
          f"bit-exact (target: every fail counted, {2 * CAPTURE_ENTRIES} halves per case)")
    return (total["results"] > 0 and total["failing"] == total["results"] and
            total["counted"] == total["failing"] and
            total["captured"] >= 2 * CAPTURE_ENTRIES * len(outcomes) and
            total["matched"] == total["captured"] and total["longest"] > CAPTURE_ENTRIES)


TARGETS = {"rate": target_rate, "latency": target_latency, "fail": target_fail}


def main():
    parser = argparse.ArgumentParser(description="Check pattern sequencer logs against the model.")
    parser.add_argument("--target", choices=sorted(TARGETS), help="print a target's figure")
    parser.add_argument("--runs", action="store_true", help="print one line per run")
    parser.add_argument("files", nargs="+", help="CASE LOG, or pairs of them with --target")
    args = parser.parse_args()
    if len(args.files) % 2 or (not args.target and len(args.files) != 2):
        parser.error("expects CASE LOG pairs")
    pairs = list(zip(args.files[0::2], args.files[1::2]))
    status = 0
    outcomes = []
    for case, log in pairs:
        code, outcome = check_one(case, log)
        status = max(status, code)
        if outcome is not None:
            outcomes.append(outcome)
            if args.runs:
                for line in outcome.run_lines():
                    print(f"  {line}")
    if args.target:
        if len(outcomes) != len(pairs) or not TARGETS[args.target](outcomes):
            print(f"target-ps-{args.target}: MISSED")
            return max(status, 1)
        print(f"target-ps-{args.target}: MET")
    return status


if __name__ == "__main__":
    sys.exit(main())
