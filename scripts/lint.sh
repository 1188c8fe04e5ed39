#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall, slang and Verible format check of a file list
# ============================================================================
set -euo pipefail

flist=$1
out=$2
top=${3:-tmu_top}
mkdir -p "$out"
: >"$out/format.log"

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

# Verible, every file as the formatter leaves it under the project's flags
for file in $(grep -v '^+' "$flist"); do
  if ! verible-verilog-format --flagfile=rtl/lint/verible.flags --verify "$file" \
      >>"$out/format.log" 2>&1; then
    echo "lint: $file is not formatted (verible-verilog-format --flagfile=rtl/lint/verible.flags)"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "lint: FAIL ($flist)"
  exit 1
fi
echo "lint: PASS ($flist)"
