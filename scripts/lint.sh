#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall and slang on a shipped file list
# ============================================================================
set -euo pipefail

flist=$1
out=$2
top=${3:-tmu_top}
mkdir -p "$out"

status=0

# Verilator, warnings fatal, waivers carry their reasons in the .vlt file
if ! verilator --lint-only -Wall --top-module "$top" -f "$flist" rtl/lint/tmu_lint.vlt \
    >"$out/verilator.log" 2>&1; then
  status=1
fi
cat "$out/verilator.log"

# slang, any warning fails
if ! slang --top "$top" -f "$flist" >"$out/slang.log" 2>&1; then
  status=1
fi
cat "$out/slang.log"
if grep -q "warning:" "$out/slang.log"; then
  status=1
fi
if ! grep -q "Build succeeded: 0 errors, 0 warnings" "$out/slang.log"; then
  status=1
fi

if [ "$status" -ne 0 ]; then
  echo "lint: FAIL ($flist)"
  exit 1
fi
echo "lint: PASS ($flist)"
