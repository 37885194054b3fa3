#!/usr/bin/env bash
# usage: run.sh TABLE [ID ...]
set -uo pipefail
table=$1
shift
root=$(pwd)
out=$root/build/mutants
mkdir -p "$out"
results=${MUTANT_RESULTS:-$out/results.tsv}
: > "$results"

declare -A build_target=(
  [test-top-smoke]=top-build
  [test-rename]=test-rename-build
  [test-sched]=test-sched-build
  [test-capctl]=test-capctl-build
  [test-csr]=test-csr-build
)

tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

  # the drawn text is followed when later edits move it, and the row is gone once the text is
  current=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/^ *//; s/ *$//')
  if [ "$current" != "$old" ]; then
    matches=$(sed 's/^ *//; s/ *$//' "$work/rtl/$file" | grep -nxF -- "$old" | cut -d: -f1)
    if [ -z "$matches" ]; then
      printf '%s\tgone\n' "$id" | tee -a "$results"
      continue
    fi
    # of several copies of the text, the one nearest the drawn line
    line=$(printf '%s\n' $matches | awk -v want="$line" \
      '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) {best = d; pick = $1}} END {print pick}')
  fi
  indent=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/[^ ].*//')
  printf '%s%s\n' "$indent" "$new" > "$work/line.txt"
  sed -i "${line}{r $work/line.txt
d}" "$work/rtl/$file"

  if ! make -C "$work" -s GW_ROOT="$work" "${build_target[$test]}" > "$work/build.log" 2>&1; then
    printf '%s\tno-build\n' "$id" | tee -a "$results"
    continue
  fi
  if make -C "$work" -s GW_ROOT="$work" "$test" > "$work/test.log" 2>&1; then
    printf '%s\tsurvived\n' "$id" | tee -a "$results"
  else
    printf '%s\tkilled\n' "$id" | tee -a "$results"
  fi
done
