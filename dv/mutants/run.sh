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

# Each row compiles the model again, so the model is built without optimization. Its tests run
# a few times slower, which costs far less than an optimized compile.
export TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

declare -A build_target=(
  [test-top-smoke]=top-build
  [test-top-small]=top-small-build
  [test-rename]=test-rename-build
  [test-sched]=test-sched-build
  [test-capctl]=test-capctl-build
  [test-csr]=test-csr-build
)

# rows to run, in table order
queue=$out/queue.$$
tail -n +2 "$table" | cut -f1 | while read -r id; do
  if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx "$id"; then echo "$id"; fi
done > "$queue"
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
  mkdir -p "$work" "$log"

  # A fresh copy gets the current time on every file, so each row verilates again and an earlier
  # row's fault is never left in a build. ccache keeps the compile of unchanged objects short.
  find "$work" -mindepth 1 -maxdepth 1 ! -name build -exec rm -rf {} +
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xmf -

  # the drawn text is followed when later edits move it, and the row is gone once the text is
  local current matches indent
  current=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/^ *//; s/ *$//')
  if [ "$current" != "$old" ]; then
    matches=$(sed 's/^ *//; s/ *$//' "$work/rtl/$file" | grep -nxF -- "$old" | cut -d: -f1)
    if [ -z "$matches" ]; then
      printf '%s\tgone\t%s\ttext not found in %s\n' "$id" "$test" "$file"
      return
    fi
    # of several copies of the text, the one nearest the drawn line
    line=$(printf '%s\n' $matches | awk -v want="$line" \
      '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) {best = d; pick = $1}} END {print pick}')
  fi
  indent=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/[^ ].*//')
  printf '%s%s\n' "$indent" "$new" > "$log/line.txt"
  sed -i "${line}{r $log/line.txt
d}" "$work/rtl/$file"
  diff -u "$root/rtl/$file" "$work/rtl/$file" > "$log/diff.txt"

  if ! make -C "$work" -s GW_ROOT="$work" "${build_target[$test]}" > "$log/build.log" 2>&1; then
    printf '%s\tno-build\t%s\tsee %s\n' "$id" "$test" "$log/build.log"
    return
  fi

  # a time-out is not a kill, while the testbench's own cycle watchdog is
  local status first
  timeout "$limit" make -C "$work" -s GW_ROOT="$work" "$test" > "$log/test.log" 2>&1
  status=$?
  first=$(grep -m1 -E '^(FAIL|ERROR|%Error)|Assertion failed|check failed' "$log/test.log" | cut -c1-200)
  if [ $status -eq 124 ]; then
    printf '%s\ttimeout\t%s\tno result within %ss\n' "$id" "$test" "$limit"
  elif [ $status -eq 0 ]; then
    printf '%s\tsurvived\t%s\t-\n' "$id" "$test"
  else
    printf '%s\tkilled\t%s\t%s\n' "$id" "$test" "${first:-exit $status}"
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
