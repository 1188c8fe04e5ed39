#!/usr/bin/env python3
# ============================================================================
# run_cases.py : build, run and check top-level cases
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASE_DIR = ROOT / "dv" / "tests" / "cases"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
CHECKER = ROOT / "dv" / "model" / "check.py"
TB_FILES = ROOT / "dv" / "tb" / "tb.f"
CASE_TIMEOUT_S = 300

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-Irtl/pkg", "-O2",
    "--timescale", "1fs/1fs", "--top-module", "tb_top",
]


# ----------------------------------------------------------------------------
# Cases and known issues
# ----------------------------------------------------------------------------
def case_build(path):
    """Returns (COARSE_W, CAL_HITS_LOG2) from the case's build line, or None."""
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 3 and words[0] == "build":
            try:
                return int(words[1], 0), int(words[2], 0)
            except ValueError:
                return None
    return None


def find_cases(names):
    if not names:
        return sorted(CASE_DIR.glob("*.case"))
    cases = []
    for name in names:
        path = Path(name)
        if not path.suffix:
            path = CASE_DIR / (name + ".case")
        cases.append(path.resolve())
    return cases


def read_known_issues(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            known[parts[0]] = parts[1] if len(parts) > 1 else ""
    return known


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build_simulator(build_root, pair, rtl_list, build_jobs, verilator, extra_flags):
    coarse_w, hits = pair
    out_dir = build_root / f"top_{coarse_w}_{hits}"
    out_dir.mkdir(parents=True, exist_ok=True)
    command = [verilator] + VERILATOR_FLAGS + extra_flags + [
        "-j", str(build_jobs),
        f"-DTB_COARSE_W={coarse_w}", f"-DTB_HITS={hits}",
        "-f", str(rtl_list), "-f", str(TB_FILES),
        "-Mdir", str(out_dir), "-o", "Vtb",
    ]
    log = out_dir / "build.log"
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        except FileNotFoundError:
            return None, f"{verilator} not found"
    binary = out_dir / "Vtb"
    if result.returncode != 0 or not binary.exists():
        return None, f"build of top_{coarse_w}_{hits} failed, see {log}"
    return binary, ""


# ----------------------------------------------------------------------------
# Run and check one case
# ----------------------------------------------------------------------------
def first_match(path, pattern):
    regex = re.compile(pattern)
    with open(path, errors="replace") as handle:
        for line in handle:
            if regex.search(line):
                return line.strip()
    return ""


def run_case(case, binary, run_dir, seed, checker, cov_dir, timeout=CASE_TIMEOUT_S):
    """Returns an empty string on a pass, otherwise the reason for the failure."""
    name = case.stem
    out = run_dir / f"{name}.out"
    log = run_dir / f"{name}.log"
    if out.exists():
        out.unlink()
    command = [
        str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
        f"+case={case}", f"+out={out}",
    ]
    if cov_dir is not None:
        command.append(f"+verilator+coverage+file+{cov_dir / (name + '.dat')}")
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"timeout after {timeout} s"

    # Assertion failures and $error stop the simulator with a non-zero code
    if result.returncode != 0:
        message = first_match(log, r"%Error|Assertion failed|%Fatal") or "no message"
        return f"simulator exit code {result.returncode}: {message}"
    problem = first_match(log, r"%Error|Assertion failed")
    if problem:
        return f"simulator reported: {problem}"
    if not out.exists():
        return "no .out written"
    # Read data and irq_o mismatches go to the checker, which knows the stream
    # cycles that bound the statistics events
    error = first_match(out, r"^error (?!apb read 0x[0-9a-f]+ in cycle \d+: data |irq in cycle )")
    if error:
        return error
    if not first_match(out, r"^done "):
        return "no done line"

    if not checker.exists():
        return f"missing checker {checker}"
    try:
        check = subprocess.run([sys.executable, str(checker), str(case), str(out)], cwd=ROOT,
                               capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"checker timeout after {timeout} s"
    (run_dir / f"{name}.check").write_text(check.stdout + check.stderr)
    if check.returncode != 0:
        lines = [line for line in (check.stdout + check.stderr).splitlines() if line.strip()]
        return "checker: " + (lines[-1] if lines else f"exit code {check.returncode}")
    return ""


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build, run and check top-level cases.")
    parser.add_argument("cases", nargs="*", help="case names or paths (default: every case)")
    parser.add_argument("-j", "--jobs", type=int, default=4, help="parallel runs")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"),
                        help="build folder")
    parser.add_argument("--seed", default=os.environ.get("SEED", "1"),
                        help="seed of the random initial state")
    parser.add_argument("--rtl", default="rtl/tmu.f", help="RTL file list")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per build")
    parser.add_argument("--no-build", action="store_true",
                        help="run on the simulators already built in the build folder")
    parser.add_argument("--build-only", action="store_true", help="build the simulators, run nothing")
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT_S,
                        help="seconds allowed for one simulation and for its check")
    parser.add_argument("--known", default=str(KNOWN_ISSUES.relative_to(ROOT)),
                        help="known issues, one '<case>  <reason>' a line")
    parser.add_argument("--checker", default=str(CHECKER.relative_to(ROOT)),
                        help="checker script, called with the case and the .out file")
    parser.add_argument("--vflags", default="",
                        help="extra Verilator flags for the builds, e.g. coverage")
    parser.add_argument("--cov-dir", default=None,
                        help="folder for one coverage file per case")
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    rtl_list = (ROOT / args.rtl).resolve()
    checker = (ROOT / args.checker).resolve()
    verilator = os.environ.get("VERILATOR", "verilator")
    extra_flags = shlex.split(args.vflags)
    cov_dir = None
    if args.cov_dir:
        cov_dir = (ROOT / args.cov_dir).resolve()
        cov_dir.mkdir(parents=True, exist_ok=True)
    known = read_known_issues((ROOT / args.known).resolve())
    cases = find_cases(args.cases)
    if not cases:
        print("no cases found")
        print("0 passed, 1 failed")
        return 1

    # Group the cases by build
    failures = {}
    groups = {}
    for case in cases:
        if not case.exists():
            failures[case.stem] = "case file not found"
            continue
        pair = case_build(case)
        if pair is None:
            failures[case.stem] = "case has no build line"
            continue
        groups.setdefault(pair, []).append(case)

    binaries = {}
    for pair in sorted(groups):
        if args.no_build:
            binary = build_root / f"top_{pair[0]}_{pair[1]}" / "Vtb"
            reason = f"no simulator {binary}, build it first"
            binary = binary if binary.exists() else None
        else:
            binary, reason = build_simulator(build_root, pair, rtl_list, args.build_jobs, verilator,
                                             extra_flags)
        if binary is None:
            for case in groups[pair]:
                failures[case.stem] = reason
        else:
            binaries[pair] = binary

    if args.build_only:
        for name, reason in failures.items():
            print(f"FAIL  {name}: {reason}")
        print(f"{len(binaries)} simulators built, {len(failures)} cases without one")
        return 1 if failures else 0

    # Runs
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for pair, binary in binaries.items():
            run_dir = binary.parent / "cases"
            run_dir.mkdir(exist_ok=True)
            for case in groups[pair]:
                runs[case.stem] = pool.submit(run_case, case, binary, run_dir, args.seed,
                                             checker, cov_dir, args.timeout)
        for name, future in runs.items():
            try:
                reason = future.result()
            except Exception as error:  # a crash of the runner itself fails the case
                reason = f"runner error: {error}"
            if reason:
                failures[name] = reason

    # Report
    passed = failed = expected = 0
    for case in cases:
        name = case.stem
        reason = failures.get(name, "")
        if not reason:
            if name in known:
                print(f"XPASS {name} (listed as a known issue)")
            else:
                print(f"PASS  {name}")
            passed += 1
        elif name in known:
            print(f"XFAIL {name}: {reason} [known: {known[name]}]")
            expected += 1
        else:
            print(f"FAIL  {name}: {reason}")
            failed += 1
    if expected:
        print(f"{expected} known issues failed as expected")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
