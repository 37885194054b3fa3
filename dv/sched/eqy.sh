#!/usr/bin/env bash
# usage: eqy.sh GOLD_REV [small|full]
# Proves the scheduler of this tree equivalent to gw_sched at GOLD_REV, both flattened, with the
# assertions left out. EQY_TIMEOUT seconds of wall clock for the whole check.
set -uo pipefail
gold_rev=$1
build=${2:-small}
limit=${EQY_TIMEOUT:-1800}
jobs=${EQY_JOBS:-2}
root=$(pwd)
work=$root/build/sched-eqy/$build
rm -rf "$work"
mkdir -p "$work/gold"

# the scheduler files of each tree, in the order of its file list
sched_files() {
  sed -n 's|^${GW_ROOT}/||p' | grep -E '/gw_(pkg|sched)[a-z_]*\.sv$'
}

gold_list=()
while read -r file; do
  git -C "$root" show "$gold_rev:$file" > "$work/gold/$(basename "$file")" || exit 1
  gold_list+=("$work/gold/$(basename "$file")")
done < <(git -C "$root" show "$gold_rev:rtl/gw_$build.f" | sched_files)

gate_list=()
while read -r file; do
  gate_list+=("$root/$file")
done < <(sched_files < "$root/rtl/gw_$build.f")

read_design() {
  echo "read_slang -D SYNTHESIS -I $root/rtl/cfg/$build $* --top gw_sched"
  echo "prep -flatten -top gw_sched"
}

# The gold registers of the old single module sit one level higher than in the split.
{
  echo "[gold]"
  read_design "${gold_list[@]}"
  echo
  echo "[gate]"
  read_design "${gate_list[@]}"
  echo
  echo "[match gw_sched]"
  echo "gold-match u_wakeup.* u_ready.u_wakeup.\\1"
  echo "gold-match u_age.* u_select.u_age.\\1"
  echo "gold-match u_delay.* u_select.u_delay.\\1"
  echo "gold-match bind_count_r u_write.bind_count_r"
  echo "gold-match unit_busy_r u_ready.unit_busy_r"
  echo "gold-match unit_recent_r u_ready.unit_recent_r"
  echo "gold-match iss_valid_r u_select.iss_valid_r"
  echo
  # one partition for the whole unit, because eqy's own split gives over ten thousand at the small build
  echo "[partition gw_sched]"
  echo "merge *"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 10"
  echo "engine smtbmc yices"
} > "$work/sched.eqy"

start=$(date +%s)
timeout "$limit" eqy -f -d "$work/eqy" -j "$jobs" "$work/sched.eqy" > "$work/eqy.log" 2>&1
status=$?
took=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  echo "gw_sched $build against $gold_rev: no result within ${limit}s"
  exit 1
fi
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "gw_sched $build against $gold_rev: equivalent (${took}s)"
  exit 0
fi
echo "gw_sched $build against $gold_rev: not proved (${took}s, exit $status), see $work/eqy.log"
grep -E "Failed to prove|ERROR" "$work/eqy.log" | head -5
exit 1
