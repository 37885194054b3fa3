#!/bin/sh
# summary.sh STA_DIR UNIT...
sta=$1
shift

fail() {
  echo "summary: $*"
  exit 1
}

for file in summary.txt units.txt setup_WC.txt setup_BC.txt hold_WC.txt hold_BC.txt; do
  test -s "$sta/$file" || fail "no $sta/$file"
done

value() {
  awk -v key="$1" '$1 == key { print $2; found = 1 } END { exit !found }' "$sta/summary.txt"
}

# whole engine
for key in cells flops area_um2; do
  number=$(value $key) || fail "no $key in $sta/summary.txt"
  case $number in
    '' | *[!0-9.]*) fail "cannot read $key in $sta/summary.txt" ;;
  esac
  echo "$key $number"
done

negative=0
for key in setup_WC setup_BC hold_WC hold_BC; do
  slack=$(value ${key}_worst) || fail "no $key slack in $sta/summary.txt"
  failing=$(value ${key}_failing_endpoints) || fail "no $key endpoint count in $sta/summary.txt"
  case $slack in
    none) fail "no timed path for $key in $sta/summary.txt" ;;
    '' | *[!0-9.-]*) fail "cannot read $key slack in $sta/summary.txt" ;;
  esac

  # past 1e6 ps is the infinity that OpenSTA gives a check without paths
  awk -v slack="$slack" 'BEGIN { exit !(slack ~ /^-?[0-9]+(\.[0-9]+)?$/ && slack + 0 >= -1e6 && slack + 0 <= 1e6) }' \
    || fail "$key slack is not a number ($slack)"

  echo "${key}_worst_ps $slack"
  echo "${key}_failing_endpoints $failing"
  case $slack in
    -*) negative=1 ;;
  esac
done

# constraints, the clock against the period of syn/rules.mk
case $CLOCK_PERIOD_PS in
  '' | *[!0-9.]*) fail "no required clock period in CLOCK_PERIOD_PS" ;;
esac
period=$(value clock_period_ps) || fail "no clock period in $sta/summary.txt"
echo "clock_period_ps $period"
status=$negative
constraints=0
awk -v period="$period" -v required="$CLOCK_PERIOD_PS" \
  'BEGIN { exit !(period ~ /^[0-9]+(\.[0-9]+)?$/ && period + 0 == required + 0) }' || constraints=1
for key in port_delay_problems unconstrained_endpoints; do
  count=$(value $key) || fail "no $key in $sta/summary.txt"
  echo "$key $count"
  case $count in
    '' | *[!0-9]*) fail "$key cannot be read, see $sta/constraints.txt" ;;
  esac
  test "$count" -eq 0 || constraints=1
done
if [ $constraints -ne 0 ]; then
  echo "the clock, a port delay or an endpoint fails its check, see $sta/constraints.txt"
  status=1
fi

# every unit has its row, with a number in every column
for unit in "$@"; do
  awk -v unit="$unit" '$1 == unit && NF == 8 { found = 1 } END { exit !found }' "$sta/units.txt" \
    || fail "no row for $unit in $sta/units.txt"
done
awk 'NR > 1 && $1 != "port" && $1 != "top" {
       for (field = 2; field <= 8; field++) if ($field !~ /^-?[0-9.]+$/) bad = bad " " $1
     }
     END { if (bad != "") { print "summary: unit without a figure:" bad; exit 1 } }' "$sta/units.txt" \
  || exit 1
cat "$sta/units.txt"

echo "worst setup groups at WC ($sta/setup_WC.txt):"
head -11 "$sta/setup_WC.txt"
if [ $negative -ne 0 ]; then
  echo "negative slack, every failing group is in $sta/setup_*.txt and $sta/hold_*.txt"
fi
exit $status
