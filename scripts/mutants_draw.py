#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py : draw mutant lines with shuf and append table rows
# ============================================================================
"""Draw one unit's share of the mutant table.

Candidate lines are the logic lines of the unit's files that one of the fixed
operators can change. shuf picks them with a fixed random source, so a draw is
repeatable. Rows are only ever appended to the table.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

HEADER = "id\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

# A split draw counts a line as control when it branches, sets a one-bit flag
# or names a control signal, and leaves loop headers and declarations out
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|=\s*1'b[01]\s*;|valid|ready|state|flush|abort|full|empty|ptr|"
                     r"head|tail|err|issue|take|push|pop|done|busy|sel|cause|idle|clear|alloc|drain|step|"
                     r"phase|due|pending|stall|timer|searching|update|decide|checking|fired|bypass|place|"
                     r"drive_on|last|start|arm|running|req|stored|past\b|order\b|written|sample|grant|irq|"
                     r"strob|cmd|level_d|_en\b|\ben\b|\bwe\b")
NEITHER = re.compile(r"^\s*(for\s*\(|\w+(\s*\[[^\]]*\])+\s+\w+(\s*\[[^\]]*\])*\s*;)")

SKIP = re.compile(r"^\s*(\w+\s*:\s*assert|//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"logic|typedef|function|endfunction|assert|cover|\))")


def candidates(path):
    rows = []
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if depth > 0 or "TMU_ASSERT" in code or "TMU_COVER" in code:
            depth += code.count("(") - code.count(")")
            continue
        if not code.strip() or SKIP.match(code):
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                rows.append((number, text, name, pattern, replacement))
                break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--file", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--klass", choices=["control", "data"], required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", default="tynset-mutants")
    parser.add_argument("--table-dir", default="dv/mutants", help="folder of the mutant table")
    parser.add_argument("--split", action="store_true",
                        help="draw only lines of the given class, control when CONTROL matches")
    args = parser.parse_args()

    path = pathlib.Path(args.file)
    table_dir = pathlib.Path(args.table_dir)
    pool = candidates(path)
    if args.split:
        pool = [row for row in pool if not NEITHER.match(row[1])
                and bool(CONTROL.search(row[1].split("//")[0])) == (args.klass == "control")]
    if len(pool) < args.count:
        sys.exit(f"{path}: only {len(pool)} candidate lines")

    source = pathlib.Path("build/mutants/random-source")
    source.parent.mkdir(parents=True, exist_ok=True)
    digest = hashlib.sha256((args.seed + str(path)).encode()).digest()
    source.write_bytes(digest * 4096)
    listing = "\n".join(str(index) for index in range(len(pool))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={source}"],
                            input=listing, capture_output=True, text=True, check=True)

    table = table_dir / "mutants.tsv"
    if not table.exists():
        table.write_text("# Deliberate test bugs. Each row is a one-line fault applied to a copy of the tree, never to the product.\n" + HEADER)
    existing = [line for line in table.read_text().splitlines()
                if line.strip() and not line.startswith(("#", "id\t"))]
    removed = table_dir / "removed.tsv"
    if removed.exists():
        existing += [line for line in removed.read_text().splitlines()[1:] if line.strip()]
    numbers = [int(line.split("\t")[0][1:]) for line in existing]
    next_id = max(numbers, default=0) + 1
    with table.open("a") as rows:
        for index in picked.stdout.split():
            number, text, name, pattern, replacement = pool[int(index)]
            mutated = re.sub(pattern, replacement, text, count=1)
            rows.write(f"M{next_id:02d}\t{path}\t{number}\t{args.klass}\t{name}\t"
                        f"{text.strip()}\t{mutated.strip()}\t{args.test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
