#!/usr/bin/env bash
# usage: miter_rev.sh UNIT REV [small|full] [DEPTH]
# Bounded check of rtl/UNIT.sv of the working tree against the same file at git revision REV, for
# changes that move state and so cannot be matched register by register. Both copies start with
# every flop and memory word at zero and get the same inputs for DEPTH cycles, and every output
# must agree in every cycle. MITER_TIMEOUT is the wall-clock limit in s.
set -uo pipefail
unit=$1
rev=$2
build=${3:-small}
depth=${4:-12}
limit=${MITER_TIMEOUT:-1800}
root=$(pwd)
work=$root/build/miter/$unit-$build
rm -rf "$work"
mkdir -p "$work"

if ! git -C "$root" show "$rev:rtl/$unit.sv" > "$work/$unit.gold.sv"; then
  echo "$unit: no rtl/$unit.sv at $rev"
  exit 1
fi

files=$(sed -n "s#^\${GW_ROOT}/rtl/##p" "$root/rtl/gw_$build.f")
read_unit() {
  local list=""
  for file in $files; do
    if [ "$file" = "$unit.sv" ]; then list="$list $1"; else list="$list $root/rtl/$file"; fi
  done
  echo "read_slang -D SYNTHESIS -I $root/rtl/cfg/$build$list --top $unit"
  echo "prep -flatten -top $unit"
  echo "memory_map"
  echo "rename $unit $2"
  echo "design -stash $2"
}

{
  read_unit "$work/$unit.gold.sv" gold
  read_unit "$root/rtl/$unit.sv" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -ignore_gold_x gold gate miter"
  echo "hierarchy -top miter"
  echo "opt_clean"
  echo "sat -verify -seq $depth -set-init-zero -prove trigger 0 -show-ports miter"
} > "$work/$unit.ys"

start=$(date +%s)
timeout "$limit" yosys -q -l "$work/yosys.log" "$work/$unit.ys" > /dev/null 2>&1
status=$?
took=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  echo "$unit $build against $rev: no result within ${limit}s"
  exit 1
fi
if [ $status -eq 0 ] && grep -q "SAT proof finished - no model found: SUCCESS" "$work/yosys.log"; then
  echo "$unit $build against $rev: outputs equal for $depth cycles from zero state (${took}s)"
  exit 0
fi
echo "$unit $build against $rev: not shown equal (${took}s, exit $status), see $work/yosys.log"
grep -E "FAIL|ERROR" "$work/yosys.log" | head -5
exit 1
