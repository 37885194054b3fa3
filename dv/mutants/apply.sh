#!/usr/bin/env bash
# usage: apply.sh ROOT WORK FILE LINE OLD NEW LOG
# Copies the tree at ROOT into WORK and puts NEW in place of the line of rtl/FILE that reads OLD.
# Exits 3 when OLD is no longer in the file.
set -uo pipefail
root=$1 work=$2 file=$3 line=$4 old=$5 new=$6 log=$7
mkdir -p "$work" "$log"

# A fresh copy gets the current time on every file, so each row verilates again and an earlier
# row's change is never left in a build. ccache keeps the compile of unchanged objects short.
find "$work" -mindepth 1 -maxdepth 1 ! -name build -exec rm -rf {} +
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xmf - || exit 1

# the text is followed when later edits move it
current=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/^ *//; s/ *$//')
if [ "$current" != "$old" ]; then
  matches=$(sed 's/^ *//; s/ *$//' "$work/rtl/$file" | grep -nxF -- "$old" | cut -d: -f1)
  [ -n "$matches" ] || exit 3
  # of several copies of the text, the one nearest the given line
  line=$(printf '%s\n' $matches | awk -v want="$line" \
    '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) {best = d; pick = $1}} END {print pick}')
fi

indent=$(sed -n "${line}p" "$work/rtl/$file" | sed 's/[^ ].*//')
printf '%s%s\n' "$indent" "$new" > "$log/line.txt"
sed -i "${line}{r $log/line.txt
d}" "$work/rtl/$file"
diff -u "$root/rtl/$file" "$work/rtl/$file" > "$log/diff.txt"
exit 0
