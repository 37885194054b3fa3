#!/usr/bin/env bash
# usage: eqy_rev.sh [-b small|full] [-j JOBS] [-s SECTIONS] -r REV UNIT
#        eqy_rev.sh [-b small|full] [-j JOBS] [-s SECTIONS] -l REV UNIT
#        eqy_rev.sh [-b small|full] [-j JOBS] [-s SECTIONS] -m ID
#        eqy_rev.sh UNIT REV [small|full]
# EQY_TIMEOUT is the wall-clock limit in s.
set -uo pipefail
build=small
jobs=1
mode=
sections=
while getopts b:j:s:r:l:m: option; do
  case $option in
    b) build=$OPTARG ;;
    j) jobs=$OPTARG ;;
    s) sections=$(realpath -e "$OPTARG") || exit 1 ;;
    r | l) mode=$option rev=$OPTARG ;;
    m) mode=m id=$OPTARG ;;
    *) exit 1 ;;
  esac
done
shift $((OPTIND - 1))
if [ -z "$mode" ]; then
  mode=r rev=${2:?usage: eqy_rev.sh UNIT REV [small|full]}
  build=${3:-small}
fi
[ "$mode" = m ] || unit=${1:?no unit given}
limit=${EQY_TIMEOUT:-1800}
root=$(pwd)
if [ ! -f "$root/rtl/gw_$build.f" ]; then
  echo "no build $build"
  exit 1
fi

case $mode in
  r) name=$unit-$build label="$unit $build against $rev" ;;
  l) name=$unit-files-$build label="$unit $build against $rev" ;;
  m) name=$id-$build label="$id $build" ;;
esac
work=$root/build/eqy/$name
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

gold=()
gate=()
case $mode in
  # the unit file from the revision, the rest of the build from the tree
  r)
    if ! git -C "$root" show "$rev:rtl/$unit.sv" > "$work/gold/$unit.sv"; then
      echo "$unit: no rtl/$unit.sv at $rev"
      exit 1
    fi
    while read -r file; do
      if [ "$file" = "$unit.sv" ]; then gold+=("$work/gold/$file"); else gold+=("$root/rtl/$file"); fi
      gate+=("$root/rtl/$file")
    done < <(sed -n "s#^\${GW_ROOT}/rtl/##p" "$root/rtl/gw_$build.f")
    ;;

  # the package and the unit's own files of each tree, in the order of its file list
  l)
    unit_files() {
      sed -n 's|^${GW_ROOT}/||p' | grep -E "/gw_(pkg|${unit#gw_})[a-z_]*\.sv\$"
    }
    while read -r file; do
      git -C "$root" show "$rev:$file" > "$work/gold/$(basename "$file")" || exit 1
      gold+=("$work/gold/$(basename "$file")")
    done < <(git -C "$root" show "$rev:rtl/gw_$build.f" | unit_files)
    while read -r file; do
      gate+=("$root/$file")
    done < <(unit_files < "$root/rtl/gw_$build.f")
    ;;

  # the present unit file against a copy with the mutant row applied
  m)
    IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
    if [ -z "${file:-}" ]; then
      echo "$id: no such row"
      exit 1
    fi
    unit=${file%.sv}

    # the row's line, found the way dv/mutants/run.sh finds it
    cp "$root/rtl/$file" "$work/gate/$file"
    current=$(sed -n "${line}p" "$work/gate/$file" | sed 's/^ *//; s/ *$//')
    if [ "$current" != "$old" ]; then
      matches=$(sed 's/^ *//; s/ *$//' "$work/gate/$file" | grep -nxF -- "$old" | cut -d: -f1)
      if [ -z "$matches" ]; then
        echo "$id: text not found in $file"
        exit 1
      fi
      line=$(printf '%s\n' $matches | awk -v want="$line" \
        '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) {best = d; pick = $1}} END {print pick}')
    fi
    indent=$(sed -n "${line}p" "$work/gate/$file" | sed 's/[^ ].*//')
    printf '%s%s\n' "$indent" "$new" > "$work/line.txt"
    sed -i "${line}{r $work/line.txt
d}" "$work/gate/$file"
    diff -u "$root/rtl/$file" "$work/gate/$file" > "$work/diff.txt"

    gold=("$root/rtl/gw_pkg.sv" "$root/rtl/$file")
    gate=("$root/rtl/gw_pkg.sv" "$work/gate/$file")
    ;;
esac

# SYNTHESIS leaves the assertions out, because yosys does not take the concurrent SVA of the units.
read_side() {
  echo "read_slang -D SYNTHESIS -I $root/rtl/cfg/$build $* --top $unit"
  case $mode in
    r)
      echo "prep -top $unit"
      echo "memory_map"
      echo "opt_clean"
      ;;
    l) echo "prep -flatten -top $unit" ;;
    m) echo "prep -top $unit" ;;
  esac
}

{
  echo "[gold]"
  read_side "${gold[@]}"
  echo
  echo "[gate]"
  read_side "${gate[@]}"
  echo
  if [ -n "$sections" ]; then
    cat "$sections"
    echo
  elif [ "$mode" = r ]; then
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
  fi
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 10"
  echo "engine smtbmc yices"
} > "$work/$name.eqy"

start=$(date +%s)
timeout "$limit" eqy -f -d "$work/eqy" -j "$jobs" "$work/$name.eqy" > "$work/eqy.log" 2>&1
status=$?
took=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  echo "$label: no result within ${limit}s"
  exit 1
fi
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "$label: equivalent (${took}s)"
  exit 0
fi
echo "$label: not proved (${took}s, exit $status), see $work/eqy.log"
grep -E "Failed to prove|ERROR|unmatched|Unmatched" "$work/eqy.log" | head -5
exit 1
