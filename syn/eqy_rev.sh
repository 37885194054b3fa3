#!/usr/bin/env bash
# usage: eqy_rev.sh UNIT REV [small|full]
# Proves rtl/UNIT.sv of the working tree equivalent to the same file at git revision REV, for
# changes meant to leave the logic of a unit as it was. EQY_TIMEOUT is the wall-clock limit in s.
set -uo pipefail
unit=$1
rev=$2
build=${3:-small}
limit=${EQY_TIMEOUT:-1800}
root=$(pwd)
work=$root/build/eqy/$unit-$build
rm -rf "$work"
mkdir -p "$work/gold"

if ! git -C "$root" show "$rev:rtl/$unit.sv" > "$work/gold/$unit.sv"; then
  echo "$unit: no rtl/$unit.sv at $rev"
  exit 1
fi

# every file of the build, the unit's own from the revision on the gold side
files=$(sed -n "s#^\${GW_ROOT}/rtl/##p" "$root/rtl/gw_$build.f")
read_unit() {
  local list=""
  for file in $files; do
    if [ "$file" = "$unit.sv" ]; then list="$list $1"; else list="$list $root/rtl/$file"; fi
  done
  echo "read_slang -D SYNTHESIS -I $root/rtl/cfg/$build$list --top $unit"
  echo "prep -top $unit"
  echo "memory_map"
  echo "opt_clean"
}

{
  echo "[gold]"
  read_unit "$work/gold/$unit.sv"
  echo
  echo "[gate]"
  read_unit "$root/rtl/$unit.sv"
  echo
  # Cuts at every net of the same name make thousands of partitions, so only the ports and
  # the registers are matched, and each unit is one partition.
  echo "[match *]"
  echo "nodefault"
  echo "gold-match i_*"
  echo "gold-match o_*"
  echo "gold-match *_r"
  echo
  echo "[collect *]"
  echo "group *"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 10"
  echo "engine smtbmc yices"
} > "$work/$unit.eqy"

start=$(date +%s)
timeout "$limit" eqy -f -d "$work/eqy" -j 1 "$work/$unit.eqy" > "$work/eqy.log" 2>&1
status=$?
took=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  echo "$unit $build against $rev: no result within ${limit}s"
  exit 1
fi
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "$unit $build against $rev: equivalent (${took}s)"
  exit 0
fi
echo "$unit $build against $rev: not proved (${took}s, exit $status), see $work/eqy.log"
grep -E "Failed to prove|ERROR|unmatched|Unmatched" "$work/eqy.log" | head -5
exit 1
