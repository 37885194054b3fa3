#!/bin/sh
# structures.sh RTLIL_FILE [LINES]
# Fine gates of a flattened unit before abc, grouped by the RTL line each
# cell came from, and flop bits grouped by register. Run from the root the
# unit was read from, so that the source lines can be quoted.
awk -v lines="${2:-40}" '
  /^ *attribute \\src / {
    source = $3
    gsub(/"/, "", source)
    sub(/\|.*/, "", source)
    sub(/\.[0-9]+(-[0-9.]+)?$/, "", source)
    next
  }
  /^ *cell / {
    flop = ($2 ~ /DFF|DLATCH/)
    if (!flop) gates[source == "" ? "unknown" : source]++
    source = ""
    next
  }
  flop && /^ *connect \\Q / {
    name = $3
    sub(/^\\/, "", name)
    gsub(/\[[0-9]+\]/, "[]", name)
    bits[name]++
    next
  }
  /^ *end/ { flop = 0 }
  /^ *(wire|module|memory|process)/ { source = "" }
  END {
    for (key in gates) print gates[key], "gates", key | "sort -rn | head -" lines " > /dev/stderr"
    for (key in bits) print bits[key], "flops", key | "sort -rn | head -" lines " > /dev/stderr"
  }
' "$1" 2>&1 | awk '
  $2 == "gates" {
    split($3, where, ":")
    text = ""
    if ((getline text < where[1]) > 0) {
      for (n = 2; n <= where[2]; n++) getline text < where[1]
      close(where[1])
    }
    gsub(/^ +| +$/, "", text)
    printf "%8d gates %-28s %s\n", $1, substr($3, index($3, "/") + 1), substr(text, 1, 70)
    next
  }
  { printf "%8d flops %s\n", $1, $3 }
'
