#!/usr/bin/env python3
# ============================================================================
# run_cases.py : build, run and check the pattern sequencer cases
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
CASE_DIR = ROOT / "dv" / "ps" / "tests" / "cases"
KNOWN_ISSUES = ROOT / "dv" / "ps" / "known_issues.txt"
CHECKER = ROOT / "dv" / "ps" / "model" / "check.py"
TG_CHECKER = ROOT / "dv" / "ps" / "tb" / "check_tg.py"
TB_LIST = ROOT / "dv" / "ps" / "tb" / "tb_ps.f"
RTL_LIST = ROOT / "rtl" / "ps.f"
CASE_TIMEOUT_S = 600

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-Irtl/pkg", "-O2",
    "--timescale", "1fs/1fs", "--top-module", "tb_ps_top",
]

CHECKER_EXIT = {1: "checker found differences", 2: "checker: malformed case or log"}


# ----------------------------------------------------------------------------
# Cases and known issues
# ----------------------------------------------------------------------------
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
    """Case name, then the reason, one a line."""
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            parts = line.split(None, 1)
            known[parts[0]] = parts[1] if len(parts) > 1 else "no reason given"
    return known


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build_simulator(out_dir, rtl_list, build_jobs, verilator, extra_flags):
    out_dir.mkdir(parents=True, exist_ok=True)
    command = [verilator] + VERILATOR_FLAGS + extra_flags + [
        "-j", str(build_jobs), "-f", str(rtl_list), "-f", str(TB_LIST),
        "-Mdir", str(out_dir), "-o", "Vtb_ps",
    ]
    log = out_dir / "build.log"
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    env=env)
        except FileNotFoundError:
            return None, f"{verilator} not found"
    binary = out_dir / "Vtb_ps"
    if result.returncode != 0 or not binary.exists():
        return None, f"testbench build failed, see {log}"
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


def last_line(path):
    lines = [line.strip() for line in path.read_text(errors="replace").splitlines() if line.strip()]
    return lines[-1] if lines else ""


def run_case(case, binary, run_dir, seed, checker, cov_dir, timeout):
    """Returns an empty string on a pass, otherwise the reason for the failure."""
    name = case.stem
    log = run_dir / f"{name}.log"
    sim = run_dir / f"{name}.sim"
    for stale in (log, run_dir / f"{name}.check"):
        if stale.exists():
            stale.unlink()
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+case={case}", f"+log={log}"]
    if cov_dir is not None:
        command.append(f"+verilator+coverage+file+{cov_dir / (name + '.dat')}")
    with open(sim, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"wall-clock time-out after {timeout} s"

    # Assertions and $fatal end the simulation with a non-zero exit code
    if result.returncode != 0:
        message = first_match(sim, r"%Error|Assertion failed|%Fatal") or "no message"
        return f"simulator exit code {result.returncode}: {message}"
    problem = first_match(sim, r"%Error|Assertion failed")
    if problem:
        return f"simulator reported: {problem}"
    if not log.exists():
        return "no log written"
    problem = first_match(log, r"^fail ")
    if problem:
        return problem
    if not last_line(log).startswith("end "):
        return "log does not end with an end line"

    # The TG model's own rules in every case, the sequencer's model unless
    # the stub stands in for the sequencer
    checkers = [TG_CHECKER] if uses_stub(case) else [TG_CHECKER, checker]
    outputs = []
    for program in checkers:
        if not program.exists():
            return f"missing checker {program.relative_to(ROOT)}"
        try:
            check = subprocess.run([sys.executable, str(program), str(case), str(log)], cwd=ROOT,
                                   capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"checker time-out after {timeout} s"
        outputs.append(check.stdout + check.stderr)
        (run_dir / f"{name}.check").write_text("".join(outputs))
        if check.returncode != 0:
            lines = [line for line in (check.stdout + check.stderr).splitlines() if line.strip()]
            reason = CHECKER_EXIT.get(check.returncode, f"checker exit code {check.returncode}")
            return f"{program.name}: {reason}" + (": " + lines[0].strip() if lines else "")
    return ""


def uses_stub(case):
    for line in case.read_text().splitlines():
        if line.split("#", 1)[0].split() == ["source", "stub"]:
            return True
    return False


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build, run and check pattern sequencer cases.")
    parser.add_argument("cases", nargs="*", help="case names or paths (default: every case)")
    parser.add_argument("-j", "--jobs", type=int, default=4, help="parallel simulations")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/ps",
                        help="build folder")
    parser.add_argument("--seed", default="1", help="seed of the random initial state")
    parser.add_argument("--rtl", default=str(RTL_LIST.relative_to(ROOT)), help="RTL file list")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs")
    parser.add_argument("--no-build", action="store_true",
                        help="run on the simulator already in the build folder")
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT_S,
                        help="wall-clock seconds for one simulation and for its check")
    parser.add_argument("--known", default=str(KNOWN_ISSUES.relative_to(ROOT)),
                        help="known issues, a case name and the reason a line")
    parser.add_argument("--checker", default=str(CHECKER.relative_to(ROOT)),
                        help="checker, called with the case and the log")
    parser.add_argument("--vflags", default="", help="extra Verilator flags, e.g. coverage")
    parser.add_argument("--cov-dir", default=None, help="folder for one coverage file per case")
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    sim_dir = build_root / "sim"
    run_dir = build_root / "cases"
    run_dir.mkdir(parents=True, exist_ok=True)
    checker = (ROOT / args.checker).resolve()
    verilator = os.environ.get("VERILATOR", "verilator")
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

    failures = {}
    for case in cases:
        if not case.exists():
            failures[case.stem] = "case file not found"

    # One simulator for every case
    if args.no_build:
        binary = sim_dir / "Vtb_ps"
        reason = f"no simulator {binary}, build it first"
        binary = binary if binary.exists() else None
    else:
        binary, reason = build_simulator(sim_dir, (ROOT / args.rtl).resolve(), args.build_jobs,
                                         verilator, shlex.split(args.vflags))

    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for case in cases:
            if case.stem in failures:
                continue
            if binary is None:
                failures[case.stem] = reason
                continue
            runs[case.stem] = pool.submit(run_case, case, binary, run_dir, args.seed, checker,
                                          cov_dir, args.timeout)
        for name, future in runs.items():
            try:
                outcome = future.result()
            except Exception as error:  # a crash of the runner fails the case
                outcome = f"runner error: {error}"
            if outcome:
                failures[name] = outcome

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
