#!/usr/bin/env bash
# ============================================================================
# run_target.sh : one full-size target run and its figure
# ============================================================================
# Usage: run_target.sh <target> <build folder> <case name>...

set -u
target=$1
build=$2
shift 2
cases="$build/cases"
runs="$build/top_24_23/cases"
mkdir -p "$cases"

fail() {
    echo "TARGET $target: $1 FAIL"
    exit 1
}

# Case generation and simulation
python3 dv/model/gen_cases.py --full --only "$@" --out "$cases" > "$build/$target.gen.log" 2>&1 ||
    fail "case generation failed, see $build/$target.gen.log"
paths=()
for name in "$@"; do
    paths+=("$(realpath "$cases/$name.case")")
done
python3 dv/tb/run_cases.py --no-build --timeout 7200 --build "$build" -j $# "${paths[@]}" > "$build/$target.run.log" 2>&1
cat "$build/$target.run.log"

# One figure per case, joined on one line
figures=()
status=0
for name in "$@"; do
    line=$(python3 dv/model/check.py --target "$target" "$cases/$name.case" "$runs/$name.out" 2>&1 |
        sed -n "s/^TARGET $target: //p")
    [ -n "$line" ] || line="no figure, the run of $name did not finish FAIL"
    [ "${line##* }" = "PASS" ] || status=1
    figures+=("${line% *}")
done
verdict=PASS
[ $status -eq 0 ] || verdict=FAIL
joined=$(printf '%s and ' "${figures[@]}")
echo "TARGET $target: ${joined% and } $verdict"
exit $status
