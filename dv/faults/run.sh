#!/usr/bin/env bash
# usage: run.sh TABLE [ID ...]
# FAULT_JOBS rows run at once, FAULT_TIMEOUT seconds of wall clock per run
set -uo pipefail
table=$(realpath "$1")
shift
root=$(pwd)
out=$root/build/sva-faults
jobs=${FAULT_JOBS:-1}
export table root out
export limit=${FAULT_TIMEOUT:-900}
export TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
mkdir -p "$out"

# one row in its own copy of the tree, on the small build
run_row() {
  local id=$1
  local assertion file line old new run options
  IFS=$'\t' read -r _ assertion file line old new run options < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local work=$out/$id/tree log=$out/$id

  bash "$root/dv/mutants/apply.sh" "$root" "$work" "$file" "$line" "$old" "$new" "$log"
  case $? in
    0) ;;
    3) printf '%s\t%s\tno\ttext not found in %s\n' "$id" "$assertion" "$file"; return ;;
    *) printf '%s\t%s\tno\tcopy of the tree failed\n' "$id" "$assertion"; return ;;
  esac

  if ! make -C "$work" -s GW_ROOT="$work" top-small-build > "$log/build.log" 2>&1; then
    printf '%s\t%s\tno\tno build, see %s\n' "$id" "$assertion" "$log/build.log"
    return
  fi

  # the run must fail on this assertion, other assertions of the same cycle are listed
  # Logs of earlier runs in the copy are removed, so that only this run can show a firing.
  [ "$options" != - ] || options=""
  rm -rf "$work/build/top-small/logs"
  (cd "$work" && timeout "$limit" python3 dv/harness/top_runs.py --bin build/top-small/obj/Vgw_tb_top \
    --logs build/top-small/logs --jobs 1 $options "$run") > "$log/test.log" 2>&1
  local status=$? fired
  fired=$(grep -ohE 'Assertion failed in [A-Za-z0-9_.]+' "$work"/build/top-small/logs/*.log 2>/dev/null |
    sed 's/.*\.//' | sort -u | paste -sd ' ')
  if [ $status -eq 124 ]; then
    printf '%s\t%s\tno\tno result within %ss\n' "$id" "$assertion" "$limit"
  elif [ $status -ne 0 ] && printf '%s\n' $fired | grep -qx "$assertion"; then
    printf '%s\t%s\tyes\t%s\n' "$id" "$assertion" "$fired"
  else
    printf '%s\t%s\tno\texit %s, fired: %s\n' "$id" "$assertion" "$status" "${fired:-none}"
  fi
}
export -f run_row

rows=$(tail -n +2 "$table" | cut -f1 | { if [ $# -eq 0 ]; then cat; else grep -xF -f <(printf '%s\n' "$@"); fi; })
for id in $rows; do rm -f "$out/$id.result"; done
printf '%s\n' $rows | xargs -P "$jobs" -I{} bash -c 'run_row {} > "$out/{}.result"'

results=$out/results.tsv
printf 'id\tassertion\tfired\tdetail\n' > "$results"
for id in $rows; do
  cat "$out/$id.result" 2>/dev/null || printf '%s\t-\tno\tno result\n' "$id"
done >> "$results"
column -t -s $'\t' "$results"
! tail -n +2 "$results" | cut -f3 | grep -qvx yes
