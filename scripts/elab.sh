#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# ============================================================================
set -euo pipefail

flist=$1
out=$2
top=${3:-tmu_top}
mkdir -p "$out"
export TMPDIR=/tmp

yosys -q -l "$out/yosys.log" -p "
  read_slang -f $flist --top $top -D SYNTHESIS;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  tee -o $out/check.txt check;
" || { echo "elab: FAIL (yosys error)"; exit 1; }

status=0
if [ -s "$out/latches.txt" ] && grep -q '\$' "$out/latches.txt"; then
  echo "elab: latches found"
  cat "$out/latches.txt"
  status=1
fi
for pattern in "found logic loop" "multiple conflicting drivers" "is used but has no driver" \
               "Drivers conflicting"; do
  if grep -qi "$pattern" "$out/check.txt"; then
    echo "elab: '$pattern'"
    grep -i -A3 "$pattern" "$out/check.txt" | head -40
    status=1
  fi
done
if ! grep -q "Found and reported" "$out/check.txt"; then
  echo "elab: check report missing"
  status=1
fi

if [ "$status" -ne 0 ]; then
  echo "elab: FAIL"
  exit 1
fi
echo "elab: PASS"
