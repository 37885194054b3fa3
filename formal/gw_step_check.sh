#!/bin/bash
# One-step induction of each assertion of a harness on its own, assuming all of them in the step
# before. usage: gw_step_check.sh out_dir timeout_s jobs top "read_slang ..." source...
# Prints one line per assertion and fails unless every step is unsat.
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
  local id=$1 name=$2 query=steps/$1.smt2 start result
  {
    echo "(set-logic QF_AUFBV)"
    grep -v '^(set-logic' model.smt2
    echo "(declare-fun s0 () |${top}_s|)"
    echo "(declare-fun s1 () |${top}_s|)"
    echo "(assert (|${top}_t| s0 s1))"
    echo "(assert (and (|${top}_h| s0) (|${top}_h| s1) (|${top}_u| s0) (|${top}_u| s1)))"
    echo "(assert (|${top}_a| s0))"
    echo "(assert (not (|${top}_a $id| s1)))"
    echo "(check-sat)"
  } > "$query"
  start=$(date +%s)
  result=$(timeout "$limit" bitwuzla "$query" 2>&1 | head -n 1) || true
  rm -f "$query"
  echo "a$id $name ${result:-timeout} $(($(date +%s) - start)) s"
}
export -f step
export top limit

grep '^; yosys-smt2-assert ' model.smt2 | awk '{print $3, ($5 != "" ? $5 : $4)}' |
  xargs -P "$jobs" -L 1 bash -c 'step "$0" "$1"' | tee steps.txt
total=$(wc -l < steps.txt)
proved=$(grep -c ' unsat ' steps.txt || true)
echo "$proved of $total steps unsat"
test "$proved" -eq "$total"
