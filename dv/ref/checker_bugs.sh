#!/usr/bin/env bash
# Runs the checker's hand-made traces and the deliberate test bugs of
# dv/ref/checker_bugs.tsv twice: with the reference checker as it was before
# the order rules (CHECKER_BASE, a commit) and with the present one. Prints
# one line per trace and per bug, with the checker's own error count and the
# number of cycles in which the bug's probe saw it act.
set -uo pipefail

table=${CHECKER_BUG_TABLE:-dv/ref/checker_bugs.tsv}
base=${CHECKER_BASE:-941b8ce}
work=$(realpath -m "${CHECKER_BUG_DIR:-build/checker-bugs}")
select=${CHECKER_BUG_SELECT:-all}
tests=${TOP_TESTS:-dv/tests/top.list}
mkdir -p "$work/old" "$work/new"

# The design's assertions are left out of every build here, so the checker
# alone judges each run.
export MUTANT_DEFINES=${CHECKER_BUG_DEFINES-+define+MKL1_NO_SVA}

# A test named NAME:SEED is NAME's line of the test list with another seed.
{
  cat "$tests"
  awk -F'\t' '$1 ~ /^[0-9]+$/ && $8 ~ /:[0-9]+$/ { print $8 }' "$table" | sort -u | while IFS=: read -r name seed; do
    awk -v name="$name" -v seed="$seed" '$1 == name { $1 = name ":" seed; sub(/\+seed=[0-9]+/, "+seed=" seed); print; found = 1 }
      END { if (!found) print "checker_bugs: no test " name > "/dev/stderr" }' "$tests"
  done
} >"$work/tests.list"
export TOP_TESTS=$work/tests.list

# the old checker, taken from the repository's history
if ! git show "$base:dv/ref/mkl1_ref_pkg.sv" >"$work/old/mkl1_ref_pkg.sv"; then
  echo "checker_bugs: no reference checker at $base" >&2
  exit 1
fi
cp dv/ref/mkl1_ref_pkg.sv "$work/new/mkl1_ref_pkg.sv"

# a testbench file list naming each checker
for which in old new; do
  sed "s#^dv/ref/mkl1_ref_pkg.sv#$work/$which/mkl1_ref_pkg.sv#" dv/tests/tests.f >"$work/$which/tests.f"
  sed "s#^-f dv/tests/tests.f#-f $work/$which/tests.f#" dv/tb/mkl1_tb.f >"$work/$which/tb.f"
done

# hand-made traces, judged by the checker's error count alone
status=0
template=${TRACE_CMD:-${SIM_CMD:-}}
[[ -n $template ]] || { echo "checker_bugs: no simulator command given (TRACE_CMD or SIM_CMD)" >&2; exit 1; }
for which in old new; do
  { echo "+define+MKL1_REF_LOUD"; sed "s#^dv/ref/mkl1_ref_pkg.sv#$work/$which/mkl1_ref_pkg.sv#" dv/unit/ref/ref.f; } >"$work/$which/ref.f"
  command=$template
  command=${command//\{top\}/tb_ref_checker}
  command=${command//\{flist\}/$work/$which/ref.f}
  command=${command//\{seed\}/1}
  command=${command//\{params\}/}
  command=${command//\{plusargs\}/}
  command=${command//\{dir\}/$work/$which/traces}
  mkdir -p "$work/$which/traces"
  bash -c "$command" >"$work/$which/traces.log" 2>&1 </dev/null
  grep -q "^case " "$work/$which/traces.log" || { echo "checker_bugs: the traces did not run with the $which checker" >&2; status=1; }
done
echo "== hand-made traces, checker errors: old | new"
paste -d'|' <(sed -n 's/^case \([a-z_]*\): \([0-9]*\) checker errors, \(.*\) expected/\1 (\3 expected): \2 /p' "$work/old/traces.log") \
  <(sed -n 's/^case [a-z_]*: \([0-9]*\) checker errors.*/ \1/p' "$work/new/traces.log")

for which in old new; do
  echo "== $which checker"
  MUTANT_TABLE=$table MUTANT_SELECT=$select MUTANT_DIR=$work/$which/runs TB_LIST=$work/$which/tb.f \
    bash dv/mutants/run_mutants.sh | tee "$work/$which/summary.log"
  grep -q "baseline .*: passed" "$work/$which/summary.log" || status=1
done

# One line per bug: each checker's result, error count and probe count. A
# checker catches the bug when it reports an error. The last column of the
# table records which checkers caught it (both, new, old or neither), and a
# run that differs from it fails.
echo "== deliberate test bugs, old checker against new"
while read -r id file test probe recorded; do
  [[ $select == all || " $select " == *" $id "* ]] || continue
  line=""
  caught=""
  for which in old new; do
    result=$(sed -n "s/^mutant $id (.*): \(killed\|SURVIVED\|no kill\)\(.*\)/\1\2/p" "$work/$which/summary.log" | head -n 1)
    log=$work/$which/runs/m$id/run/log
    errors=$(sed -n 's/^ref: \([0-9]*\) errors$/\1/p' "$log" 2>/dev/null | tail -n 1)
    same=$(cmp -s <(grep '^summary' "$log" 2>/dev/null) <(grep '^summary' "$work/$which/runs/baseline/$test/log" 2>/dev/null) && echo ", run as without it")
    acted="no probe"
    [[ $probe == - ]] || acted="probe $(grep -c "^probe: the fault acted" "$log" 2>/dev/null)"
    line+=" | $which: ${result:-not run}, checker errors ${errors:-none printed}, $acted$same"
    [[ -n $errors ]] || { caught+=" unknown"; continue; }
    ((errors > 0)) && caught+=" $which"
  done
  case $caught in
    " old new") caught=both ;;
    " new" | " old") caught=${caught# } ;;
    "") caught=neither ;;
    *) caught="not judged" ;;
  esac
  if [[ $caught != "$recorded" ]]; then
    line+=" | caught by $caught, the table says $recorded"
    status=1
  fi
  echo "bug $id $file $test$line"
done < <(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1, $2, $8, ($10 == "-" ? "-" : "+"), $11 }' "$table")
exit $status
