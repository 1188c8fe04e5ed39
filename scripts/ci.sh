#!/usr/bin/env bash
# ============================================================================
# ci.sh : run the CI steps side by side and summarize them
# ============================================================================
# Arguments: the output folder, then STEP:WEIGHT for each make target. A step
# gets a share of the cores by its weight, at least one job, and writes
# OUT/STEP.log with its build folder in OUT/STEP. No more steps run at once
# than there are cores. CI_CORES and CI_STEP_TIMEOUT (seconds) override nproc
# and the time-out of a step.
set -uo pipefail

out=$1
shift
cores=${CI_CORES:-$(nproc)}
limit=${CI_STEP_TIMEOUT:-6000}
mkdir -p "$out"

total=0
for spec in "$@"; do
  total=$((total + ${spec#*:}))
done

# ----------------------------------------------------------------------------
# Start every step
# ----------------------------------------------------------------------------
# timeout runs each step in a process group of its own, so a stop of this
# script is passed on to every step explicitly.
trap 'kill -TERM $(jobs -p) 2>/dev/null; wait; exit 143' INT TERM

echo "ci: $# steps on $cores cores, logs in $out"
for spec in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$cores" ]; do
    wait -n
  done
  step=${spec%%:*}
  jobs=$(((cores * ${spec#*:} + total - 1) / total))
  jobs=$((jobs < 1 ? 1 : jobs))
  rm -rf "${out:?}/$step" "$out/$step.log" "$out/$step.result"
  echo "ci: $step started with $jobs jobs"
  (
    trap 'kill -TERM $child 2>/dev/null' TERM
    start=$(date +%s)
    timeout -k 30 "$limit" make --no-print-directory -k "$step" JOBS="$jobs" \
      BUILD="$out/$step" </dev/null >"$out/$step.log" 2>&1 &
    child=$!
    wait $child
    code=$?
    echo "$code $(($(date +%s) - start)) $jobs" >"$out/$step.result"
  ) &
done
wait

# ----------------------------------------------------------------------------
# One line a step
# ----------------------------------------------------------------------------
echo
echo "ci: step, wall time, jobs, exit code and the last line of its log"
status=0
for spec in "$@"; do
  step=${spec%%:*}
  code=missing
  seconds=0
  jobs=-
  read -r code seconds jobs 2>/dev/null <"$out/$step.result"
  verdict=PASS
  if [ "$code" != 0 ]; then
    verdict=FAIL
    status=1
  fi
  [ "$code" = 124 ] && code="124, timed out after $limit s"
  last=$(grep -v -E '^(make|\s*$)' "$out/$step.log" 2>/dev/null | tail -1)
  printf '%s  %-12s %3d:%02d  %2s jobs  exit %s  %s\n' "$verdict" "$step" \
    $((seconds / 60)) $((seconds % 60)) "$jobs" "$code" "$last"
done

# ----------------------------------------------------------------------------
# Top-level cases of every block, counted as make test counts them
# ----------------------------------------------------------------------------
# Each coverage step runs its block's cases and logs them in top.log.
echo
passed=0
failed=0
logs=$(ls "$out"/*/*/top.log 2>/dev/null)
for log in ${logs:-"$out/*/*/top.log"}; do
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" 2>/dev/null | tail -1)
  if [ -z "$counts" ]; then
    echo "ci: no case totals in $log"
    status=1
    passed=
    break
  fi
  grep -E '^(FAIL|XFAIL|XPASS) ' "$log"
  echo "$log: $counts"
  read -r pass _ fail _ <<<"$counts"
  passed=$((passed + pass))
  failed=$((failed + fail))
done
echo "ci: $([ "$status" = 0 ] && echo PASS || echo FAIL)"
[ -n "$passed" ] && echo "$passed passed, $failed failed"
exit $status
