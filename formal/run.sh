#!/usr/bin/env bash
# Formal proof runner

set -euo pipefail

usage() {
  echo "usage: $0 [--jobs N] [--timeout SECONDS] [--out DIR] [--tasks REGEX] [--costs FILE]" >&2
  exit 2
}

jobs=2
timeout_seconds=600
out=build/formal
pattern=
costs=/dev/null
while [[ $# -gt 0 ]]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --tasks) pattern=$2; shift 2 ;;
    --costs) costs=$2; shift 2 ;;
    *) usage ;;
  esac
done
[[ -f $costs ]] || costs=/dev/null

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

# Start the longest tasks first
awk 'FILENAME == ARGV[1] { if ($1 == "formal") time[$2] = $3 + 0; next }
     { key = $1 "/" $2; print ((key in time) ? time[key] : 0) "\t" $0 }' "$costs" "$out/tasks.txt" |
  sort -s -t $'\t' -k1,1nr | cut -f2- >"$out/tasks.sorted"
mv "$out/tasks.sorted" "$out/tasks.txt"

count=$(wc -l <"$out/tasks.txt")
if [[ $count -eq 0 ]]; then
  echo "error: no formal task selected" >&2
  exit 1
fi
echo "formal: $count tasks on $jobs jobs, ${timeout_seconds} processor seconds each"

# Run one task and report it. Each process of a task gets the limit in processor time, so a
# loaded machine does not fail a proof that would pass, and the task gets eight times the
# limit in wall time.
run_task() {
  local unit=$1 task=$2 start=$SECONDS status log processor
  log=$OUT/$unit-$task.log
  set +e
  TIMEFORMAT='%U %S'
  {
    time {
      (cd "$FORMAL_DIR" && ulimit -t "$TIMEOUT" &&
        exec timeout --kill-after=10 $((8 * TIMEOUT)) "$SBY" -f -d "$OUT/$unit-$task" \
          "$unit.sby" "$task") >"$log" 2>&1
    }
  } 2>"$OUT/$unit-$task.times"
  status=$?
  set -e
  processor=$(tail -n 1 "$OUT/$unit-$task.times" | awk '{ printf "%.0f", $1 + $2 }')
  local took="$((SECONDS - start))s, ${processor:-0}s processor"
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log"; then
    echo "PASS $unit $task ($took)"
  elif [[ $status -eq 124 || $status -eq 137 || $status -eq 152 ]]; then
    echo "FAIL $unit $task ($took, timeout, $log)"
  else
    echo "FAIL $unit $task ($took, $log)"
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
