#!/bin/bash
# One-step induction of the assertions of a harness, one query per assertion or group, assuming all
# of them in the step before. Fails unless every query is unsat.
# usage: gw_step_check.sh out_dir timeout_s jobs top "read_slang ..." source...
# STEP_GROUPS lists ranges or single ids ("0 1 2-10 ...") and must hold every assertion exactly once.
# Without it, STEP_FILTER (an extended regular expression on "id name") picks assertions, asked one
# at a time or, with STEP_GROUP=1, together. STEP_SOLVER is bitwuzla (default), yices or boolector.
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
  local id=$1 name=$2 query=steps/$1.smt2 start result solver
  {
    echo "(set-logic QF_AUFBV)"
    grep -v '^(set-logic' model.smt2
    echo "(declare-fun s0 () |${top}_s|)"
    echo "(declare-fun s1 () |${top}_s|)"
    echo "(assert (|${top}_t| s0 s1))"
    echo "(assert (and (|${top}_h| s0) (|${top}_h| s1) (|${top}_u| s0) (|${top}_u| s1)))"
    echo "(assert (|${top}_a| s0))"
    echo "(assert (not (and true$(for i in ${id//,/ }; do echo -n " (|${top}_a $i| s1)"; done))))"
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

# ranges of ids asked together
if [ -n "${STEP_GROUPS:-}" ]; then
  awk -v groups="$STEP_GROUPS" '
    BEGIN {n = split(groups, range, " ")}
    {id[NR] = $1}
    END {
      for (g = 1; g <= n; g++) {
        if (split(range[g], bound, "-") == 1) bound[2] = bound[1]
        ids = ""
        for (i = bound[1]; i <= bound[2]; i++) {ids = ids (ids == "" ? "" : ",") i; seen[i]++}
        print ids, "group" range[g]
      }
      for (i = 1; i <= NR; i++) if (seen[id[i]] != 1) {print "assertion " id[i] " not in exactly one group" > "/dev/stderr"; bad = 1}
      for (i in seen) if (i + 0 >= NR) {print "group id " i " out of range" > "/dev/stderr"; bad = 1}
      exit bad
    }' asserts.txt > queries.txt
else
  grep -E -- "${STEP_FILTER:-.}" asserts.txt > queries.txt || true
fi

cat queries.txt |
  if [ -n "${STEP_GROUP:-}" ]; then
    awk '{ids = ids sep $1; sep = ","} END {if (ids != "") print ids, "group"}'
  else
    cat
  fi |
  xargs -r -P "$jobs" -L 1 bash -c 'step "$0" "$1"' | tee steps.txt
total=$(wc -l < steps.txt)
proved=$(grep -c ' unsat ' steps.txt || true)
echo "$proved of $total steps unsat"
test "$total" -gt 0 && test "$proved" -eq "$total"
