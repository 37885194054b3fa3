#!/bin/bash
# One-step induction of the assertions of a harness, one query per group, assuming all of them in
# the step before. Fails unless every query is unsat.
# usage: gw_step_check.sh out_dir timeout_s jobs top "read_slang ..." source...
# STEP_GROUPS holds entries "pattern[:size][@assumed]". Pattern is an awk regular expression that
# must match the whole assertion name, and every assertion must match exactly one entry. The
# matches are asked in chunks of size (all at once without it). Assertions that match assumed are
# also assumed in the step after. They must come from entries without their own assumed list,
# which keeps the argument one level deep and so sound.
# Without STEP_GROUPS, STEP_FILTER (an extended regular expression on "id name") picks assertions,
# asked one at a time or, with STEP_GROUP=1, together. STEP_SOLVER is bitwuzla (default), yices or
# boolector.
set -euo pipefail
out=$1
limit=$2
jobs=$3
top=$4
read_cmd=$5
shift 5

rm -rf "$out"
mkdir -p "$out/src" "$out/steps"
cp "$@" "$out/src/"
cd "$out"

# the passes of the sby smtbmc model
cat > model.ys << SCRIPT
$read_cmd
prep -top $top
hierarchy -smtcheck
rename -witness
scc -select
simplemap
select -clear
memory_nordff
async2sync
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
check
setundef -undriven -anyseq
opt -fast
rename -witness
opt_clean
hierarchy -smtcheck
delete */t:\$print
formalff -assume
dffunmap
write_smt2 -wires ../model.smt2
SCRIPT
(cd src && yosys -ql ../model.log ../model.ys)

step() {
  local id=$1 name=$2 assumed=${3:--} query=steps/$1.smt2 start result solver
  {
    echo "(set-logic QF_AUFBV)"
    grep -v '^(set-logic' model.smt2
    echo "(declare-fun s0 () |${top}_s|)"
    echo "(declare-fun s1 () |${top}_s|)"
    echo "(assert (|${top}_t| s0 s1))"
    echo "(assert (and (|${top}_h| s0) (|${top}_h| s1) (|${top}_u| s0) (|${top}_u| s1)))"
    echo "(assert (|${top}_a| s0))"
    if [ "$assumed" != - ]; then
      echo "(assert (and true$(for i in ${assumed//,/ }; do echo -n " (|${top}_a $i| s1)"; done)))"
    fi
    if [ "$id" != premise ]; then
      echo "(assert (not (and true$(for i in ${id//,/ }; do echo -n " (|${top}_a $i| s1)"; done))))"
    fi
    echo "(check-sat)"
  } > "$query"
  start=$(date +%s)
  case ${STEP_SOLVER:-bitwuzla} in
    yices) solver=(yices-smt2) ;;
    boolector) solver=(boolector --smt2) ;;
    *) solver=(bitwuzla) ;;
  esac
  result=$(timeout "$limit" "${solver[@]}" "$query" 2>&1 | head -n 1) || true
  rm -f "$query"
  id=${id//,/+}
  echo "a$id $name ${result:-timeout} $(($(date +%s) - start)) s"
}
export -f step
export top limit STEP_SOLVER

grep '^; yosys-smt2-assert ' model.smt2 | awk '{print $3, ($5 != "" ? $5 : $4)}' > asserts.txt

# groups of assertions by name
if [ -n "${STEP_GROUPS:-}" ]; then
  : > queries.txt
  for entry in $STEP_GROUPS; do
    assumed=-
    size=0
    if [[ $entry == *@* ]]; then
      assumed=$(awk -v pattern="^(${entry#*@})$" '$2 ~ pattern {printf "%s%s", sep, $1; sep = ","}' asserts.txt)
      entry=${entry%@*}
      test -n "$assumed" || { echo "no assertion matches the assumed list of $entry" >&2; exit 1; }
    fi
    if [[ $entry == *:* ]]; then
      size=${entry#*:}
      entry=${entry%:*}
    fi
    awk -v pattern="^($entry)$" -v size="$size" -v assumed="$assumed" -v entry="$entry" '
      $2 ~ pattern {ids = ids sep $1; sep = ","; n++}
      size > 0 && n == size {print ids, entry, assumed; ids = ""; sep = ""; n = 0}
      END {if (n > 0) print ids, entry, assumed}' asserts.txt >> queries.txt
  done

  # every assertion once, and assumed ones proved without assumptions of their own
  awk 'NR == FNR {id[$1] = 1; total++; next}
    {
      split($1, ids, ",")
      for (i in ids) seen[ids[i]]++
      if ($3 != "-") {split($3, used, ","); for (i in used) assumed[used[i]] = 1; for (i in ids) upper[ids[i]] = 1}
    }
    END {
      for (i in id) if (seen[i] != 1) {print "assertion " i " not in exactly one group" > "/dev/stderr"; bad = 1}
      for (i in assumed) if (i in upper) {print "assumed assertion " i " has assumptions of its own" > "/dev/stderr"; bad = 1}
      exit bad
    }' asserts.txt queries.txt
else
  grep -E -- "${STEP_FILTER:-.}" asserts.txt > queries.txt || true
fi

# Without a goal the query must be sat. Otherwise the assertions contradict each other or the
# assumptions, and every step query would be unsat whatever the design does.
step premise premise | tee premise.txt
grep -q ' sat ' premise.txt || { echo 'the assertions and assumptions admit no step' >&2; exit 1; }

cat queries.txt |
  if [ -n "${STEP_GROUP:-}" ]; then
    awk '{ids = ids sep $1; sep = ","} END {if (ids != "") print ids, "group"}'
  else
    cat
  fi |
  xargs -r -P "$jobs" -L 1 bash -c 'step "$0" "$1" "${2:--}"' | tee steps.txt
total=$(wc -l < steps.txt)
proved=$(grep -c ' unsat ' steps.txt || true)
echo "$proved of $total steps unsat"
test "$total" -gt 0 && test "$proved" -eq "$total"
