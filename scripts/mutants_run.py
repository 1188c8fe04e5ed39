#!/usr/bin/env python3
# ============================================================================
# mutants_run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Run every row of the mutant table against its test.

Each mutant is applied to a copy of the tree under build/mutants. A mutant is
killed when its test fails. A copy that does not build is reported as such and
is never counted as a kill. Waived survivors are listed in the waiver file.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

TABLE_DIR = pathlib.Path("dv/mutants")
FILE_LIST = "rtl/tmu.f"
TOP = "tmu_top"
EQY_SCRIPT = """[gold]
read_slang -D SYNTHESIS -f {gold} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS -f {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc yices
"""

# Optional first strategy: a quick yosys sat per partition, sby for the rest
EQY_SAT = """[strategy sat]
use sat
depth 2
timeout {timeout}

"""
WORK = pathlib.Path("build/mutants")
EQY_JOBS = 0
SAT_TIMEOUT = 0

# Reasons of the case runner that show a check failing, the only kills
CASE_KILLS = ("simulator exit code", "simulator reported", "checker found differences", "fail ",
              "log does not end")


def run_baseline(targets, timeout):
    """Run every target on an unmutated copy, so that a broken target kills nothing."""
    tree = WORK / "baseline"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(".", tree, ignore=shutil.ignore_patterns("build", ".git"))
    logs = []
    for test in targets:
        try:
            result = subprocess.run(["make", "-C", str(tree), test, "BUILD=build", "JOBS=2"],
                                    capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"{test} timed out on the unmutated tree"
        logs.append(result.stdout + result.stderr)
        (WORK / "baseline.log").write_text("".join(logs))
        if result.returncode != 0:
            return f"{test} fails on the unmutated tree"
    return ""


def run_one(row, timeout):
    ident, path, line, _, _, old, new, test = row
    tree = WORK / ident
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(".", tree, ignore=shutil.ignore_patterns("build", ".git"))
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)

    # The drawn line is found by its text, white space folded, nearest to its
    # drawn line number, so that edits elsewhere in the file do not lose it
    def folded(text):
        return " ".join(text.split())

    number = int(line) - 1
    if number >= len(lines) or folded(lines[number]) != folded(old):
        matches = [index for index, text in enumerate(lines) if folded(text) == folded(old)]
        if not matches:
            return ident, "LINE-GONE", ""
        number = min(matches, key=lambda index: abs(index - number))
    current = lines[number]
    indent = current[: len(current) - len(current.lstrip())]
    lines[number] = indent + new + "\n"
    target.write_text("".join(lines))

    # The shipped front end must accept the mutated tree
    check = subprocess.run(["slang", "--top", TOP, "-f", FILE_LIST, "-q"], cwd=tree,
                           capture_output=True, text=True)
    if check.returncode != 0:
        (WORK / f"{ident}.log").write_text(check.stdout + check.stderr)
        return ident, "NO-BUILD", ""
    try:
        result = subprocess.run(["make", "-C", str(tree), test, "BUILD=build", "JOBS=2"],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "TIMEOUT", ""
    log = result.stdout + result.stderr
    (WORK / f"{ident}.log").write_text(log)
    if result.returncode == 0:
        return ident, "SURVIVED", ""

    # Case runs list each failed case with its reason. Only a failed check
    # kills. A failed build, a time-out or a missing file does not.
    # A runner that checks with several programs names the one that failed
    reasons = [re.sub(r"^[\w.]+\.py: ", "", reason)
               for reason in re.findall(r"^FAIL  \S+: (.*)$", log, re.MULTILINE)]
    if reasons:
        if any(reason.startswith(CASE_KILLS) for reason in reasons):
            return ident, "KILLED", ""
        if any("time-out" in reason for reason in reasons):
            return ident, "TIMEOUT", ""
        return ident, "NO-BUILD", ""
    if "V e r i l a t i o n   R e p o r t" not in log and "DONE (" not in log:
        return ident, "NO-BUILD", ""
    return ident, "KILLED", ""


def prove_equivalent(ident, path, timeout):
    """Prove with eqy that the mutated module equals the original."""
    tree = WORK / ident
    top = pathlib.Path(path).stem
    config = WORK / f"{ident}.eqy"
    root = pathlib.Path.cwd()
    gold_list = []
    gate_list = []
    for entry in pathlib.Path(FILE_LIST).read_text().split():
        if entry.startswith("+incdir+"):
            include = "+incdir+" + str(root / entry[len("+incdir+"):])
            gold_list.append(include)
            gate_list.append(include)
        else:
            gold_list.append(str(root / entry))
            gate_list.append(str((tree / entry).resolve() if entry == path else root / entry))
    (WORK / f"{ident}_gold.f").write_text("\n".join(gold_list) + "\n")
    (WORK / f"{ident}_gate.f").write_text("\n".join(gate_list) + "\n")
    script = EQY_SCRIPT.format(gold=(WORK / f"{ident}_gold.f").resolve(),
                               gate=(WORK / f"{ident}_gate.f").resolve(), top=top)
    if SAT_TIMEOUT:
        script = script.replace("[strategy sby]", EQY_SAT.format(timeout=SAT_TIMEOUT) + "[strategy sby]")
    config.write_text(script)
    jobs = ["-j", str(EQY_JOBS)] if EQY_JOBS else []
    try:
        result = subprocess.run(["eqy", "-f", str(config), "-d", str(WORK / f"{ident}_eqy")] + jobs,
                                capture_output=True, text=True, timeout=timeout,
                                env={**os.environ, "TMPDIR": "/tmp"})
    except subprocess.TimeoutExpired:
        return False
    (WORK / f"{ident}_eqy.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def main():
    global FILE_LIST, TOP, WORK, EQY_JOBS, SAT_TIMEOUT
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--table-dir", default=str(TABLE_DIR), help="folder of the mutant tables")
    parser.add_argument("--list", default=FILE_LIST, help="file list of the slang check and the proof")
    parser.add_argument("--top", default=TOP, help="top of the slang check")
    parser.add_argument("--work", default=str(WORK), help="folder of the mutated copies")
    parser.add_argument("--eqy-jobs", type=int, default=0, help="parallel partitions of one proof")
    parser.add_argument("--eqy-sat", type=int, default=0,
                        help="seconds of yosys sat per partition before sby (default: sby only)")
    parser.add_argument("--baseline", action="store_true",
                        help="also run every target on an unmutated copy, which must pass")
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    args = parser.parse_args()

    FILE_LIST, TOP, WORK = args.list, args.top, pathlib.Path(args.work)
    EQY_JOBS, SAT_TIMEOUT = args.eqy_jobs, args.eqy_sat
    table_dir = pathlib.Path(args.table_dir)
    table = table_dir / "mutants.tsv"
    waivers = table_dir / "waivers.tsv"
    equivalent_list = table_dir / "equivalent.tsv"

    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line.strip() and not line.startswith(("#", "id\t"))]
    if args.ids:
        rows = [row for row in rows if row[0] in args.ids]
    waived = set()
    if waivers.exists():
        waived = {line.split("\t")[0] for line in waivers.read_text().splitlines()[1:] if line}
    WORK.mkdir(parents=True, exist_ok=True)

    equivalent = set()
    if equivalent_list.exists():
        equivalent = {line.split("\t")[0] for line in equivalent_list.read_text().splitlines()[1:]
                      if line}
    paths = {row[0]: row[1] for row in rows}

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        baseline = None
        if args.baseline:
            baseline = pool.submit(run_baseline, sorted({row[7] for row in rows}), args.timeout)
        outcomes = list(pool.map(lambda row: run_one(row, args.timeout), rows))

        # Survivors listed as equivalent must be proved so in this run
        proofs = {ident: pool.submit(prove_equivalent, ident, paths[ident], args.timeout)
                  for ident, outcome, _ in outcomes
                  if outcome == "SURVIVED" and ident in equivalent}
        proved = {ident: future.result() for ident, future in proofs.items()}

    failed = 0
    passed = 0
    if baseline is not None:
        problem = baseline.result()
        print(f"baseline: {problem or 'every target passes on the unmutated tree'}")
        failed += bool(problem)
    for ident, outcome, _ in outcomes:
        label = outcome
        ok = outcome == "KILLED"
        if outcome == "SURVIVED" and proved.get(ident):
            ok = True
            label = "SURVIVED, proved equivalent by eqy"
        elif outcome == "SURVIVED" and ident in proofs:
            label = "SURVIVED, equivalence proof failed"
        elif outcome == "SURVIVED" and ident in waived:
            ok = True
            label = "SURVIVED (waived)"
        print(f"{ident} {label}")
        passed += ok
        failed += not ok
    print(f"mutants: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
