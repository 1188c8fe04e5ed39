#!/usr/bin/env python3
# ============================================================================
# run_system.py : build, run and check the sequencer and generator cases
# ============================================================================

import argparse
import concurrent.futures
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
CASE_DIR = HERE / "tests" / "cases"
KNOWN_ISSUES = ROOT / "dv" / "ps" / "known_issues.txt"
CHECKER = HERE / "check_system.py"
TB_LIST = HERE / "tb_ps_tg.f"
RTL_LISTS = [ROOT / "rtl" / "tg.f", ROOT / "rtl" / "ps.f"]
CASE_TIMEOUT_S = 600

sys.path.insert(0, str(ROOT / "dv" / "ps"))
from run_cases import first_match, last_line, read_known_issues  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-Irtl/pkg", "-O2",
    "--timescale", "1fs/1fs", "--top-module", "tb_ps_tg_top",
]

CHECKER_EXIT = {1: "checker found differences", 2: "checker: malformed case or log"}


# ----------------------------------------------------------------------------
# Cases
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


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def merged_rtl_list(out_dir):
    """Both blocks' file lists in order, each shared cell once."""
    seen = set()
    lines = []
    for rtl_list in RTL_LISTS:
        for line in rtl_list.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("//") and line not in seen:
                seen.add(line)
                lines.append(line)
    path = out_dir / "rtl.f"
    path.write_text("\n".join(lines) + "\n")
    return path


def build_simulator(out_dir, build_jobs, verilator):
    out_dir.mkdir(parents=True, exist_ok=True)
    command = [verilator] + VERILATOR_FLAGS + [
        "-j", str(build_jobs), "-f", str(merged_rtl_list(out_dir)), "-f", str(TB_LIST),
        "-Mdir", str(out_dir), "-o", "Vtb_ps_tg",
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
    binary = out_dir / "Vtb_ps_tg"
    if result.returncode != 0 or not binary.exists():
        return None, f"testbench build failed, see {log}"
    return binary, ""


# ----------------------------------------------------------------------------
# Run and check one case
# ----------------------------------------------------------------------------
def run_case(case, binary, run_dir, seed, timeout):
    """Returns an empty string on a pass, otherwise the reason for the failure."""
    name = case.stem
    ps_log = run_dir / f"{name}.ps.log"
    tg_log = run_dir / f"{name}.tg.log"
    sim = run_dir / f"{name}.sim"
    check_out = run_dir / f"{name}.check"
    for stale in (ps_log, tg_log, check_out):
        if stale.exists():
            stale.unlink()
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+case={case}", f"+log={ps_log}", f"+tglog={tg_log}"]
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
    for log in (ps_log, tg_log):
        if not log.exists():
            return f"no log {log.name} written"
        problem = first_match(log, r"^fail ")
        if problem:
            return problem
        if not last_line(log).startswith("end "):
            return f"{log.name} does not end with an end line"

    try:
        check = subprocess.run([sys.executable, str(CHECKER), str(case), str(ps_log), str(tg_log),
                                "--work", str(run_dir)], cwd=ROOT, capture_output=True,
                               text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"checker time-out after {timeout} s"
    check_out.write_text(check.stdout + check.stderr)
    if check.returncode != 0:
        lines = [line for line in (check.stdout + check.stderr).splitlines() if line.strip()]
        reason = CHECKER_EXIT.get(check.returncode, f"checker exit code {check.returncode}")
        return reason + (": " + lines[0].strip() if lines else "")
    return ""


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Build, run and check the pattern sequencer in front of the timing generator.")
    parser.add_argument("cases", nargs="*", help="case names or paths (default: every case)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel simulations")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/ps_tg",
                        help="build folder")
    parser.add_argument("--seed", default="1", help="seed of the random initial state")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs")
    parser.add_argument("--no-build", action="store_true",
                        help="run on the simulator already in the build folder")
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT_S,
                        help="wall-clock seconds for one simulation and for its check")
    parser.add_argument("--known", default=str(KNOWN_ISSUES.relative_to(ROOT)),
                        help="known issues, a case name and the reason a line")
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    sim_dir = build_root / "sim"
    run_dir = build_root / "cases"
    run_dir.mkdir(parents=True, exist_ok=True)
    verilator = os.environ.get("VERILATOR", "verilator")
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

    if args.no_build:
        binary = sim_dir / "Vtb_ps_tg"
        reason = f"no simulator {binary}, build it first"
        binary = binary if binary.exists() else None
    else:
        binary, reason = build_simulator(sim_dir, args.build_jobs, verilator)

    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for case in cases:
            if case.stem in failures:
                continue
            if binary is None:
                failures[case.stem] = reason
                continue
            runs[case.stem] = pool.submit(run_case, case, binary, run_dir, args.seed,
                                          args.timeout)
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
