#!/usr/bin/env bash
# Protocol model runs

set -uo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${MODEL_BUILD:-$model_dir/../build/model}
threads=${MODEL_THREADS:-2}
time_limit=${MODEL_TIME_LIMIT:-300}
only=${MODEL_RUNS:-}

# Check the tools
if ! command -v rumur >/dev/null 2>&1; then
  echo "model: rumur not found (install the Debian package rumur)" >&2
  exit 1
fi
if ! command -v cc >/dev/null 2>&1; then
  echo "model: no C compiler (cc) found" >&2
  exit 1
fi
mkdir -p "$build_dir" || exit 1

# name; model; constant overrides; extra rumur options; expected result; covers
#
# An expected failure names the error the run must stop on, so that a variant
# failing for an unrelated reason (a missed cover, a timeout) still counts as
# a failure of the run. The last field removes the covers that cannot be
# reached in a run: "none" removes all of them, any other text is a pattern
# for the cover names to remove.
wb_only='eviction crossed|SnpCur copy|snoop data owed|upgrade granted|write-back sent bogus|discard'
rs_only='uncached write sent after its read'
runs=(
  "msg_wb;chx_msg;LAST_ADDRESS=0;;pass;$rs_only"
  "msg_rs;chx_msg;FIRST_ADDRESS=1;;pass;$wb_only"
  "msg_two;chx_msg;;--bound 12;pass;none"
  "replay;chx_msg;REPLAYS=true;;pass;none"
  "relax_a;chx_msg;LAST_ADDRESS=0 RELAX_SNOOP_OVERTAKES_GRANT=true;;fail:invariant \"single writer\"|host read returns the last write;"
  "relax_b;chx_msg;LAST_ADDRESS=0 RELAX_GRANT_BEFORE_SNOOP_DONE=true;;fail:fill data is current;"
  "relax_c;chx_msg;LAST_ADDRESS=0 RELAX_SNOOPS_FROM_TWO_TRANSACTIONS=true;;fail:host read returns the last write;"
  "relax_d;chx_msg;LAST_ADDRESS=0 RELAX_DISCARD_DIRTY=true;;fail:host read returns the last write;"
  "relax_e;chx_msg;LAST_ADDRESS=0 RELAX_SNPCUR_FORWARDS=true;;fail:host read returns the last write;"
  "relax_f;chx_msg;LAST_ADDRESS=0 RELAX_CLEAN_INVALIDATE_KEEPS_FRESH=true;;fail:host read returns the last write;"
  "relax_g;chx_msg;FIRST_ADDRESS=1 RELAX_WRINV_BEFORE_SNOOP=true;;fail:deadlock|liveness;"
  "bank;chx_bank;;;pass;"
  "bank_victim_bypass_off;chx_bank;VICTIM_BYPASS=false WAYS=2 LINES=3;;fail:lookup of a line being evicted;"
  "bank_live_recheck_off;chx_bank;LIVE_RECHECK=false;;fail:joined a freed entry;"
  "bank_cam_fold_off;chx_bank;CAM_FOLD=false;;fail:performed out of order|second host transaction|lookup of a line being evicted;"
  "bank_free_hold_off;chx_bank;FREE_HOLD=false;;fail:joined a freed entry;"
  "reserve;chx_reserve;;;pass;waiter is passed over|refused"
  "reserve_unordered;chx_reserve;ORDER_CHECK=true;;fail:a waiter is passed over at most its bound;refused"
  "reserve_ordered;chx_reserve;ORDER_CHECK=true WAITER_ORDER=true;;pass;waiter is passed over|refused"
)

passed=0
failed=0

# Apply constant overrides to a copy of the model
make_variant() {
  local source=$1 target=$2 overrides=$3 covers=$4 options=$5
  cp "$source" "$target" || return 1
  local pair name value
  for pair in $overrides; do
    name=${pair%%=*}
    value=${pair#*=}
    if ! grep -Eq "^[[:space:]]*$name:[[:space:]]*[^;]+;" "$target"; then
      echo "model: constant $name not found in $source" >&2
      return 1
    fi
    sed -Ei "s/^([[:space:]]*$name:[[:space:]]*)[^;]+;/\1$value;/" "$target" || return 1
  done
  if [ "$covers" = none ]; then
    sed -Ei '/^[[:space:]]*cover "/d' "$target" || return 1
  elif [ -n "$covers" ]; then
    sed -Ei "/^[[:space:]]*cover \"[^\"]*($covers)/d" "$target" || return 1
  fi
  # A search cut off at a depth cannot decide a liveness property.
  if [[ $options == *--bound* ]]; then
    sed -Ei '/^liveness /,/;[[:space:]]*$/d' "$target" || return 1
  fi
}

# Reduce a counterexample to the rules that fired
summarize_trace() {
  grep -E '^(Startstate|Rule) ' "$1" | sed -E 's/ fired\.$//; s/^Rule //'
}

for entry in "${runs[@]}"; do
  IFS=';' read -r name model overrides options expect covers <<<"$entry"
  if [ -n "$only" ] && ! [[ $name =~ $only ]]; then
    continue
  fi

  source="$model_dir/$model.m"
  variant="$build_dir/$name.m"
  log="$build_dir/$name.log"

  # Generate, compile and run
  if ! make_variant "$source" "$variant" "$overrides" "$covers" "$options"; then
    echo "FAIL  $name  (could not generate the variant)"
    failed=$((failed + 1))
    continue
  fi
  # shellcheck disable=SC2086
  if ! rumur --quiet --deadlock-detection stuck --pack-state off --threads "$threads" $options \
      --output "$build_dir/$name.c" "$variant" >"$build_dir/$name.rumur.log" 2>&1; then
    echo "FAIL  $name  (rumur rejected the model, see $build_dir/$name.rumur.log)"
    failed=$((failed + 1))
    continue
  fi
  if ! cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread \
      >"$build_dir/$name.cc.log" 2>&1; then
    echo "FAIL  $name  (C compile failed, see $build_dir/$name.cc.log)"
    failed=$((failed + 1))
    continue
  fi
  start=$(date +%s)
  timeout "$time_limit" "$build_dir/$name" >"$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | cut -d' ' -f1)
  states=${states:-?}
  error=$(grep -A 2 'error trace for the error' "$log" | sed -n 3p | sed -E 's/^[[:space:]]+//')

  # Judge the result
  verdict=FAIL
  detail=""
  if [ "$status" -eq 124 ]; then
    detail="timed out after ${time_limit}s"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      verdict=PASS
    else
      detail="expected to pass: ${error:-$(grep -m1 'not hit' "$log" || echo "exit $status")}"
    fi
  else
    wanted=${expect#fail:}
    if [ "$status" -ne 0 ] && [[ $error =~ $wanted ]]; then
      verdict=PASS
      detail="found: $error"
      summarize_trace "$log" >"$build_dir/$name.trace"
    elif [ "$status" -eq 0 ]; then
      detail="relaxed variant found no violation"
    else
      detail="stopped on an unexpected error: ${error:-exit $status}"
    fi
  fi

  printf '%-4s  %-24s %10s states %5ss  %s\n' "$verdict" "$name" "$states" "$seconds" "$detail"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
