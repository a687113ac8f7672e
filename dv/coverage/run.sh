#!/usr/bin/env bash
# Coverage under Verilator
set -euo pipefail

HERE=$(cd "$(dirname "$0")" && pwd)
list=${TEST_LIST:-dv/tests/tests.list}
out=${COVERAGE_OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
cpu_limit=${COVERAGE_TIMEOUT:-3000}
target=${COVERAGE_TARGET:-90}
pattern=${TESTS:-}
costs=${COVERAGE_COSTS:-}

for tool in verilator verilator_coverage; do
  command -v $tool >/dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done
[[ -f $list ]] || { echo "error: no test list at $list" >&2; exit 1; }
[[ -f $out/results.txt ]] && mv "$out/results.txt" "$out/last_results.txt"
rm -rf "$out/runs" "$out/merged.dat" "$out/coverage.info" "$out/annotated"
mkdir -p "$out/builds" "$out/runs"

# Build one testbench, words: jobs, optimization, file list, top, parameters and C sources
build_one() {
  local directory=$1 jobs=$2 optimization=$3 filelist=$4 top=$5 start=$SECONDS status=0 processor
  shift 5
  local makeflags="OPT_FAST=$optimization OPT_SLOW=-O0 OPT_GLOBAL=-O2 -f $HERE/optimize.mk"
  local groups=()
  mkdir -p "$directory"

  # Compile each file of an optimized build on its own, so the jobs share the compile and
  # optimize.mk can pick out the huge files
  [[ $optimization == -O0 ]] || groups=(--output-groups 0)
  command -v ccache >/dev/null && makeflags+=" OBJCACHE=ccache"
  TIMEFORMAT='%U %S'
  {
    time {
      # Drop the make job server of an enclosing make, which would hold the compile to one job
      env -u MAKEFLAGS -u MFLAGS \
        verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
        -Wno-style --x-initial unique --x-assign unique --timescale 1ns/1ps \
        -MAKEFLAGS "$makeflags" "${groups[@]}" dv/coverage/verilator.vlt -f "$filelist" \
        --top-module "$top" "$@" -j "$jobs" --Mdir "$directory/obj" -o sim \
        >"$directory/build.log" 2>&1
    }
  } 2>"$directory/times.txt" || status=$?
  processor=$(tail -n 1 "$directory/times.txt" | awk '{ printf "%.0f", $1 + $2 }')
  if [[ $status -eq 0 ]]; then
    echo "BUILT $(basename "$directory") ($((SECONDS - start))s, ${processor}s processor)"
  else
    echo "FAIL $(basename "$directory") (build, $((SECONDS - start))s, ${processor}s processor," \
      "$directory/build.log)"
  fi
}

# Run one test, words: known, name, build, seed, plusargs
run_one() {
  local known=$1 name=$2 build=$3 seed=$4 start=$SECONDS status="no build" verdict=FAIL processor=0
  shift 4
  local directory=$OUT/runs/$name
  mkdir -p "$directory"
  if [[ -x $build/obj/sim ]]; then
    status=0
    local command=("$(realpath "$build")/obj/sim" "+verilator+seed+$seed" +verilator+rand+reset+2
      +verilator+coverage+file+coverage.dat "$@")
    echo "# ${command[*]}" >"$directory/sim.log"
    # Limit processor time, so a loaded machine does not fail a run that would pass, and keep a
    # wall limit for a run that stops making progress
    TIMEFORMAT='%U %S'
    {
      time {
        (cd "$directory" && ulimit -t "$CPU_LIMIT" &&
          exec timeout --kill-after=10 $((8 * CPU_LIMIT)) "${command[@]}") \
          >>"$directory/sim.log" 2>&1
      }
    } 2>"$directory/times.txt" || status=$?
    processor=$(tail -n 1 "$directory/times.txt" | awk '{ printf "%.0f", $1 + $2 }')
    if [[ $status -eq 0 && -s $directory/coverage.dat ]] &&
      grep -q '^TEST PASSED' "$directory/sim.log" &&
      ! grep -q -E '^%(Error|Fatal)|TEST FAILED|Assertion failed' "$directory/sim.log"; then
      verdict=PASS
    fi
  fi
  [[ $known == 1 ]] && verdict=KNOWN-$verdict
  echo "$verdict $name ($((SECONDS - start))s, ${processor:-0}s processor, exit $status," \
    "$directory/sim.log)"
}
export -f build_one run_one
export OUT=$out CPU_LIMIT=$cpu_limit HERE

# Select tests and group them by build: file list, top, parameters and C sources
: >"$out/selected.txt"
: >"$out/builds.txt"
while read -r name filelist top seed rest; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  known=0
  [[ $name == known:* ]] && known=1 && name=${name#known:}
  [[ -n $pattern && ! $name =~ $pattern ]] && continue
  build_words=()
  plusargs=()
  for word in ${rest:-}; do
    case $word in
      -G*=* | *.c) build_words+=("$word") ;;
      +*) plusargs+=("$word") ;;
      random-init=*/*) seed=${word#random-init=} && seed=${seed%%/*} ;;
      *) echo "error: $list: unknown word '$word' on the line of $name" >&2; exit 1 ;;
    esac
  done
  key="$filelist $top ${build_words[*]}"
  build=$out/builds/$top-$(md5sum <<<"$key" | cut -c1-10)
  grep -q -F -x "$build $key" "$out/builds.txt" || echo "$build $key" >>"$out/builds.txt"
  echo "$known $name $build $seed ${plusargs[*]}" >>"$out/selected.txt"
done <"$list"
selected=$(wc -l <"$out/selected.txt")
[[ $selected -gt 0 ]] || { echo "error: no test selected" >&2; exit 1; }

# Order the runs longest first, by the processor seconds of the last run in this folder where
# there is one, and by the committed costs otherwise. A test without a coverage cost is ranked
# by its cost in the simulator.
[[ -f $costs ]] || costs=/dev/null
last=$out/last_results.txt
[[ -f $last ]] || last=/dev/null
awk 'FILENAME == ARGV[1] { if ($1 == "test" || $1 == "coverage") time[$2] = $3 + 0; next }
     FILENAME == ARGV[2] { if ($4 ~ /^[0-9]+s$/) time[$2] = $4 + 0; next }
     { print (($2 in time) ? time[$2] : 0) "\t" $0 }' "$costs" "$last" "$out/selected.txt" |
  sort -s -t $'\t' -k1,1nr | cut -f2- >"$out/order.txt"
builds=$(wc -l <"$out/builds.txt")
echo "coverage: $selected tests on $builds builds, $jobs jobs, ${cpu_limit} processor seconds a run"

# Build every testbench, the one with most runs first and on every job. Optimize the code of
# the testbenches with more than ten runs, and compile the others, whose runs are short,
# without optimization.
export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$out")/ccache}
start=$SECONDS
awk 'NR == FNR { runs[$3]++; next } { print runs[$1] "\t" $0 }' "$out/selected.txt" \
  "$out/builds.txt" | sort -s -t $'\t' -k1,1nr |
  awk -F '\t' -v jobs="$jobs" '{ split($2, words, " "); sub(/^[^ ]+/, "", $2)
    print words[1] " " (NR == 1 ? jobs : 1) " " ($1 > 10 ? "-O2" : "-O0") $2 }' |
  xargs -r -d '\n' -n 1 -P "$jobs" bash -c 'build_one $1' build | tee "$out/built.txt"
echo "coverage: builds took $((SECONDS - start))s"
if [[ -n ${COVERAGE_BUILD_ONLY:-} ]]; then
  ! grep -q '^FAIL ' "$out/built.txt"
  exit
fi

# Run every test
start=$SECONDS
xargs -r -d '\n' -n 1 -P "$jobs" bash -c 'run_one $1' run <"$out/order.txt" | tee "$out/results.txt"
echo "coverage: runs took $((SECONDS - start))s"

errors=0
count() { grep -c "$1" "$out/results.txt" || true; }
echo "$(count ^KNOWN-) known ($(count ^KNOWN-FAIL) failed, $(count ^KNOWN-PASS) passed)"
echo "$(count '^PASS ') passed, $(count '^FAIL ') failed"
if [[ $(count .) -ne $selected || $(count '^FAIL ') -gt 0 ]] || grep -q '^FAIL ' "$out/built.txt"; then
  echo "error: coverage builds or runs failed" >&2
  errors=1
fi

# Merge the runs that passed
start=$SECONDS
mapfile -t data < <(awk -v runs="$out/runs" '$1 ~ /PASS$/ { print runs "/" $2 "/coverage.dat" }' \
  "$out/results.txt")
[[ ${#data[@]} -gt 0 ]] || { echo "error: no coverage data" >&2; exit 1; }
verilator_coverage --write "$out/merged.dat" "${data[@]}"
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat"
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null
echo "coverage: merge took $((SECONDS - start))s"

# Report against the target and the reasons files
dv/coverage/report.py "$out/merged.dat" "$out/coverage.info" "$target" "$out" || errors=1
exit $errors
