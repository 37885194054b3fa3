#!/bin/sh
# summary.sh SYNTH_STAT STA_DIR
stat=$1
sta=$2

cells=$(awk '$3 == "cells" { print $1; exit }' "$stat")
area=$(awk -F': ' '/Chip area for module/ { print $2; exit }' "$stat")
flops=$(awk '$3 ~ /^DFF/ { total += $1 } END { print total + 0 }' "$stat")

status=0
for value in "$cells" "$area"; do
  case $value in
    '' | *[!0-9.]*) echo "summary: cannot read $stat"; exit 1 ;;
  esac
done

echo "cells $cells"
echo "flops $flops"
echo "area_um2 $area"

for key in setup_WC setup_BC hold_WC hold_BC; do
  slack=$(awk -v key="${key}_worst" '$1 == key { print $2 }' "$sta/summary.txt")
  failing=$(awk -v key="${key}_failing_endpoints" '$1 == key { print $2 }' "$sta/summary.txt")
  case $slack in
    '' | *[!0-9.-]*) echo "summary: no $key slack in $sta/summary.txt"; exit 1 ;;
  esac
  echo "${key}_worst_ps $slack"
  echo "${key}_failing_endpoints $failing"
  case $slack in
    -*) status=1 ;;
  esac
done

if [ $status -ne 0 ]; then
  echo "negative slack, worst groups in $sta/setup_WC.txt and $sta/hold_BC.txt:"
  head -16 "$sta/setup_WC.txt"
fi
exit $status
