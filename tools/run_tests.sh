#!/usr/bin/env bash
# Test runner on the Poppy simulator
set -euo pipefail

list=dv/tests/tests.list
root=$(pwd -P)
build=${BUILD:-build}
pattern=${TESTS:-}
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-600}
wall_factor=${TEST_WALL_FACTOR:-8}
simulator=${SIMULATOR:-poppy}
costs=${TEST_COSTS:-.ci/costs.txt}

usage() {
  echo "usage: $0 [--list FILE] [--build DIR] [--tests REGEX] [--jobs N] [--timeout S]" \
    "[--costs FILE]" >&2
  exit 2
}

# Run one test and print its verdict line
run_one() {
  local known=$1 name=$2 filelist=$3 top=$4 seed=$5
  shift 5
  local directory="$build/tests/$name"
  local log="$directory/sim.log"
  local tree="$directory/tree"
  local words=() start status verdict details entry
  mkdir -p "$directory"

  # Run in a folder of links to the top-level entries, so the file lists still resolve. Poppy
  # compiles the C sources with TMPDIR=. and writes its .poppy-*.d folder where it runs, and
  # in the repository root those scratch files would be shared with every other job.
  rm -rf "$tree"
  mkdir -p "$tree"
  for entry in "$root"/*; do
    [[ $entry -ef $build ]] || ln -s "$entry" "$tree/"
  done

  # Words after the seed: plusargs, top-level parameters, C sources for DPI,
  # and random-init=SEED/MODULE for a random start state of MODULE
  for word in "$@"; do
    case $word in
      +* | -G*=* | *.c) words+=("$word") ;;
      random-init=*/*)
        local setting=${word#random-init=}
        words+=("--two-state=random:${setting%%/*}" "--two-state-module" "${setting#*/}")
        ;;
      *)
        echo "FAIL $name: unknown word '$word' in the test list" >"$log"
        echo "FAIL $name (bad test line)"
        return 0
        ;;
    esac
  done

  # Limit processor time, so a loaded machine gives a slower run rather than a failure, and keep
  # a wall limit for a run that stops making progress. Builds and output stay on one thread,
  # because the default takes one a core and triples the processor time of a test that runs
  # beside many others.
  local wall_seconds=$((wall_factor * timeout_seconds)) cpu_times processor
  local command=("$simulator" sim --threads 1 --build-threads 1 --timescale 1ns/1ps
    -f "$filelist" --top "$top" --seed "$seed" "${words[@]}")
  start=$SECONDS
  status=0
  echo "# cd $tree && ${command[*]}" >"$log"
  TIMEFORMAT='%U %S'
  {
    time {
      (cd "$tree" && ulimit -t "$timeout_seconds" &&
        exec timeout --kill-after=10 "$wall_seconds" "${command[@]}") >>"$log" 2>&1
    }
  } 2>"$directory/times.txt" || status=$?
  read -r -a cpu_times < <(tail -n 1 "$directory/times.txt") || cpu_times=(0 0)
  processor=$(awk -v user="${cpu_times[0]:-0}" -v sys="${cpu_times[1]:-0}" \
    'BEGIN { printf "%.0f", user + sys }')

  if [[ $status -eq 124 || $status -eq 137 && $((SECONDS - start)) -ge $wall_seconds ]]; then
    verdict="FAIL"
    echo "# timeout after ${wall_seconds}s of wall time" >>"$log"
  elif [[ $status -eq 152 || $status -eq 137 ]]; then
    verdict="FAIL"
    echo "# timeout after ${timeout_seconds} processor seconds" >>"$log"
  elif [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$log" &&
    ! grep -q -E '^(ERROR|FATAL):|^%(Error|Fatal)|TEST FAILED|Assertion failed|AssertFail' "$log"; then
    verdict="PASS"
  else
    verdict="FAIL"
  fi

  if [[ $known == 1 ]]; then
    verdict="KNOWN-$verdict"
  fi
  # Print the verdict and the first errors in one write, so parallel jobs do not interleave
  local report="$verdict $name ($((SECONDS - start))s, ${processor}s processor, exit $status, $log)"
  if [[ $verdict == *FAIL ]]; then
    details=$(grep -m 3 -E '^(ERROR|FATAL):|^%(Error|Fatal)|error:|TEST FAILED|timeout after' "$log" || true)
    [[ -n $details ]] || details=$(tail -n 2 "$log")
    report+=$'\n'$(sed 's/^/    /' <<<"$details")
  fi
  printf '%s\n' "$report"
}

if [[ ${1:-} == --one ]]; then
  read -r -a fields <<<"${2:-}"
  run_one "${fields[@]}"
  exit 0
fi

while [[ $# -gt 0 ]]; do
  case $1 in
    --list) list=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --tests) pattern=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --costs) costs=$2; shift 2 ;;
    *) usage ;;
  esac
done

if ! command -v "$simulator" >/dev/null; then
  echo "error: the simulator ($simulator) is not on PATH" >&2
  exit 1
fi
if [[ ! -f $list ]]; then
  echo "error: no test list at $list" >&2
  exit 1
fi

# Collect the selected lines as one record a line
records="$build/tests/selected.txt"
mkdir -p "$build/tests"
: >"$records"
while read -r name filelist top seed rest; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  known=0
  if [[ $name == known:* ]]; then
    known=1
    name=${name#known:}
  fi
  if [[ -z ${seed:-} ]]; then
    echo "error: test line for '$name' needs a file list, a top and a seed" >&2
    exit 1
  fi
  if [[ -n $pattern ]] && ! [[ $name =~ $pattern ]]; then
    continue
  fi
  printf '%s\n' "$known $name $filelist $top $seed ${rest:-}" >>"$records"
done <"$list"

# Start the longest tests first, by the processor seconds of the last run where this build
# folder has one, and by the committed costs otherwise
results="$build/tests/results.txt"
last=$results
[[ -f $costs ]] || costs=/dev/null
[[ -f $last ]] || last=/dev/null
awk 'FILENAME == ARGV[1] { if ($1 == "test") time[$2] = $3 + 0; next }
     FILENAME == ARGV[2] { if ($4 ~ /^[0-9]+s$/) time[$2] = $4 + 0; next }
     { print (($2 in time) ? time[$2] : 0) "\t" $0 }' "$costs" "$last" "$records" |
  sort -s -t $'\t' -k1,1nr | cut -f2- >"$records.sorted"
mv "$records.sorted" "$records"

selected=$(wc -l <"$records")
echo "running $selected tests from $list on $jobs jobs, ${timeout_seconds} processor seconds each"

# Run in parallel and print each verdict as it arrives
export BUILD=$build SIMULATOR=$simulator TEST_TIMEOUT=$timeout_seconds TEST_WALL_FACTOR=$wall_factor
xargs -r -d '\n' -n 1 -P "$jobs" "$0" --one <"$records" | tee "$results"

passed=$(grep -c '^PASS ' "$results" || true)
failed=$(grep -c '^FAIL ' "$results" || true)
known_failed=$(grep -c '^KNOWN-FAIL ' "$results" || true)
known_passed=$(grep -c '^KNOWN-PASS ' "$results" || true)

if [[ $known_passed -gt 0 ]]; then
  echo "known failing tests that now pass (take them off the known list):"
  grep '^KNOWN-PASS ' "$results" | sed 's/^/  /'
fi
echo "$((known_failed + known_passed)) known ($known_failed failed, $known_passed passed)"
echo "$passed passed, $failed failed"

if [[ $((passed + failed + known_failed + known_passed)) -ne $selected ]]; then
  echo "error: $selected tests selected but only $((passed + failed + known_failed + known_passed)) reported" >&2
  exit 1
fi
if [[ $selected -eq 0 ]]; then
  echo "error: no test ran" >&2
  exit 1
fi
[[ $failed -eq 0 ]]
