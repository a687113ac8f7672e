#!/usr/bin/env bash
# Formal proof runner

set -euo pipefail

usage() {
  echo "usage: $0 [--jobs N] [--timeout SECONDS] [--out DIR] [--tasks REGEX]" >&2
  exit 2
}

jobs=2
timeout_seconds=600
out=build/formal
pattern=
while [[ $# -gt 0 ]]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --tasks) pattern=$2; shift 2 ;;
    *) usage ;;
  esac
done

formal_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
export SBY=${SBY:-sby} TMPDIR=/tmp OUT=$out TIMEOUT=$timeout_seconds FORMAL_DIR=$formal_dir

# List every task of every proof file
for file in "$formal_dir"/*.sby; do
  unit=$(basename "$file" .sby)
  sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;s/[[:space:]].*//;p}' "$file" |
    sed "s/^/$unit /"
done | { if [[ -n $pattern ]]; then grep -E -- "$pattern" || true; else cat; fi; } >"$out/tasks.txt"

count=$(wc -l <"$out/tasks.txt")
if [[ $count -eq 0 ]]; then
  echo "error: no formal task selected" >&2
  exit 1
fi
echo "formal: $count tasks on $jobs jobs, ${timeout_seconds}s each"

# Run one task and report it
run_task() {
  local unit=$1 task=$2 start=$SECONDS status log
  log=$OUT/$unit-$task.log
  set +e
  (cd "$FORMAL_DIR" && timeout --kill-after=10 "$TIMEOUT" "$SBY" -f -d "$OUT/$unit-$task" \
    "$unit.sby" "$task") >"$log" 2>&1
  status=$?
  set -e
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log"; then
    echo "PASS $unit $task ($((SECONDS - start))s)"
  elif [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "FAIL $unit $task (timeout after $((SECONDS - start))s)"
  else
    echo "FAIL $unit $task ($((SECONDS - start))s, $log)"
    grep -m 3 -E 'failed assertion|unreached cover|ERROR' "$log" | sed 's/^/    /' || true
  fi
}
export -f run_task

start=$SECONDS
xargs -r -d '\n' -n 1 -P "$jobs" bash -c 'run_task $1' formal <"$out/tasks.txt" |
  tee "$out/results.txt"

# Summarize; a task that did not report counts as failed
passed=$(grep -c '^PASS' "$out/results.txt" || true)
failed=$((count - passed))
echo "formal: $passed passed, $failed failed, $((SECONDS - start))s in all"
[[ $failed -eq 0 ]]
