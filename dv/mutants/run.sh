#!/usr/bin/env bash
# usage: run.sh TABLE [ID ...]
# MUTANT_JOBS rows run at once, MUTANT_TIMEOUT seconds of wall clock per test
set -uo pipefail
table=$(realpath "$1")
shift
root=$(pwd)
out=$root/build/mutants
mkdir -p "$out"
results=${MUTANT_RESULTS:-$out/results.tsv}
jobs=${MUTANT_JOBS:-1}
limit=${MUTANT_TIMEOUT:-1800}

# Each row compiles its model again, so every model is built without optimization. Its tests run
# a few times slower, which costs far less than an optimized compile. The caps and rename
# testbenches set -O1 through -CFLAGS, which Verilator keeps in VM_USER_CFLAGS, so their rows
# clear it on the command line, and the command line reaches the make that Verilator starts.
export TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
export SCHED_OPT="$TOP_OPT"
unit_opt="$TOP_OPT VM_USER_CFLAGS="

# Each row builds the smallest model that holds the runs that kill its faults, and those runs go
# one at a time through the make variable of run_var, stopping at the first failure, since any
# failing run is a kill. A row that survives still runs every one of them. The other builds of the
# row's target are taken as built (make -o) and given no runs.
declare -A build_target=(
  [test-top-smoke]=top-build
  [test-top-small]=top-small-build
  [test-rename]=build/vrename/small/Vgw_freelist_tb
  [test-sched]=build/vsched/small/Vgw_sched_tb
  [test-capctl]=build/caps/capctl_small/Vgw_capctl_tb
  [test-csr]=test-csr-build
)
declare -A test_args=(
  [test-rename]="-o build/vrename/full/Vgw_rename_tb -o build/vrename/small/Vgw_rename_tb \
    -o build/vrename/full/Vgw_freelist_tb RENAME_SEEDS= RENAME_SMALL_SEEDS= FREELIST_SEEDS="
  [test-sched]="-o build/vsched/full/Vgw_sched_tb SCHED_SEEDS="
  [test-capctl]="-o build/caps/capctl_full/Vgw_capctl_tb CAPS_SEEDS="
)
declare -A build_args=(
  [test-rename]=$unit_opt
  [test-capctl]=$unit_opt
  [test-csr]=$unit_opt
)
declare -A run_var=(
  [test-top-small]=TOP_SMALL
  [test-rename]=FREELIST_SMALL_SEEDS
  [test-sched]=SCHED_SMALL_SEEDS
)

# The unit testbench rows start first, because each compiles its whole testbench again, while the
# top-level rows after the first in a lane get most objects from ccache.
declare -A start_order=(
  [test-sched]=1
  [test-capctl]=2
  [test-rename]=3
  [test-top-smoke]=4
  [test-csr]=5
  [test-top-small]=6
)

# rows to run, in start order
queue=$out/queue.$$
tail -n +2 "$table" | cut -f1,7 | while IFS=$'\t' read -r id test; do
  if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx "$id"; then echo "${start_order[$test]:-9} $id"; fi
done | sort -s -n -k1,1 | cut -d' ' -f2 > "$queue"
for id in "$@"; do
  grep -qx "$id" "$queue" || printf '%s\tmissing\t-\tno such row\n' "$id" >> "$queue.missing"
done
while read -r id; do rm -f "$out/$id.result"; done < "$queue"

# one row in the lane's own copy of the tree
run_row() {
  local lane=$1 id=$2
  local file line kind old new test
  IFS=$'\t' read -r _ file line kind old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local work=$out/lane$lane
  local log=$out/$id

  # the row is gone once its text is
  local applied
  bash "$root/dv/mutants/apply.sh" "$root" "$work" "$file" "$line" "$old" "$new" "$log"
  applied=$?
  if [ $applied -eq 3 ]; then
    printf '%s\tgone\t%s\ttext not found in %s\n' "$id" "$test" "$file"
    return
  elif [ $applied -ne 0 ]; then
    printf '%s\tno-apply\t%s\tcopy of the tree failed\n' "$id" "$test"
    return
  fi

  if ! make -C "$work" -s GW_ROOT="$work" ${build_args[$test]:-} ${build_target[$test]} > "$log/build.log" 2>&1; then
    printf '%s\tno-build\t%s\tsee %s\n' "$id" "$test" "$log/build.log"
    return
  fi

  # a time-out is not a kill, while the testbench's own cycle watchdog is
  local status first runs="" run variable=${run_var[$test]:-}
  [ -z "$variable" ] ||
    runs=$(make -C "$work" -s --no-print-directory GW_ROOT="$work" --eval "list-runs: ; @echo \$($variable)" list-runs)

  : > "$log/test.log"
  if [ -n "$runs" ]; then
    local start left
    start=$(date +%s)
    for run in $runs; do
      left=$((limit - ($(date +%s) - start)))
      [ $left -gt 0 ] || { status=124; break; }
      timeout "$left" make -C "$work" -s GW_ROOT="$work" ${test_args[$test]:-} "$test" "$variable=$run" TOP_JOBS=1 \
        >> "$log/test.log" 2>&1
      status=$?
      [ $status -eq 0 ] || break
    done
  else
    timeout "$limit" make -C "$work" -s GW_ROOT="$work" ${test_args[$test]:-} "$test" > "$log/test.log" 2>&1
    status=$?
  fi

  # a kill needs a failing check in the log, so that a test that could not run is never a kill
  first=$(grep -m1 -E '^ *(FAIL|ERROR|%Error)|Assertion failed|check failed|errors +FAIL$' "$log/test.log" | cut -c1-200)
  if [ $status -eq 124 ]; then
    printf '%s\ttimeout\t%s\tno result within %ss\n' "$id" "$test" "$limit"
  elif [ $status -eq 0 ]; then
    printf '%s\tsurvived\t%s\t-\n' "$id" "$test"
  elif [ -n "$first" ]; then
    printf '%s\tkilled\t%s\t%s\n' "$id" "$test" "$first"
  else
    printf '%s\tno-check\t%s\texit %s without a failing check, see %s\n' "$id" "$test" "$status" "$log/test.log"
  fi
}

# each lane takes the next row from the queue until it is empty
lane_loop() {
  local lane=$1 id
  while true; do
    id=$(flock "$queue.lock" sh -c 'head -n1 "$1"; sed -i 1d "$1"' _ "$queue")
    [ -n "$id" ] || break
    run_row "$lane" "$id" | tee "$out/$id.result"
  done
}

: > "$queue.lock"
for lane in $(seq 1 "$jobs"); do
  lane_loop "$lane" &
done
wait

: > "$results"
while read -r id; do
  cat "$out/$id.result" 2>/dev/null || printf '%s\tnot-run\t-\tno result\n' "$id"
done < <(tail -n +2 "$table" | cut -f1 | { if [ $# -eq 0 ]; then cat; else grep -xF -f <(printf '%s\n' "$@"); fi; }) >> "$results"
cat "$queue.missing" 2>/dev/null >> "$results"
rm -f "$queue" "$queue.lock" "$queue.missing"
