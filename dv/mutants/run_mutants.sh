#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of rtl/, runs the row's
# top-level or unit test against it and reports killed or survived. A build error or
# a wall-clock time-out is no kill; the testbench's cycle watchdog is. A row
# whose test is eqy or sby is proved equivalent to the design instead, and a
# waived row runs its test but may survive.
set -uo pipefail
shopt -u patsub_replacement 2>/dev/null || true

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
tests=${TOP_TESTS:-dv/tests/top.list}
tb_list=${TB_LIST:-dv/tb/mkl1_tb.f}
template=${SIM_CMD:-}
fail_pattern=${SIM_FAIL:-}
work=$(realpath -m "${MUTANT_DIR:-build/mutants}")
limit=${MUTANT_TIMEOUT:-900}
select=${MUTANT_SELECT:-ci}  # ci: rows marked yes or waived, all: every row, or a list of ids
jobs=${MUTANT_JOBS:-2}
equiv_jobs=${MUTANT_EQY_JOBS:-$(nproc)}
equiv_limit=${MUTANT_EQY_TIMEOUT:-1800}
defines=${MUTANT_DEFINES:-}  # +define+ words for the copy's builds only

if [[ -z $template ]]; then
  echo "run_mutants: no simulator command given (SIM_CMD)" >&2
  exit 1
fi
for file in "$table" "$tests" "$tb_list" rtl/mkl1.f; do
  [[ -r $file ]] || { echo "run_mutants: $file is missing" >&2; exit 1; }
done
mkdir -p "$work"

unit_lists=${UNIT_LISTS:-$(ls dv/unit/*/tests.list 2>/dev/null)}
unit_template=${UNIT_SIM_CMD:-$template}

# the line of a unit test: name, top, file list, arguments, expectation
unit_line() {
  [[ -n $unit_lists ]] || return 1
  awk -v name="$1" '{ sub(/#.*/, "") } $1 == name { print; found = 1; exit } END { exit !found }' $unit_lists
}

# plusargs of a top-level test
plusargs_of() {
  awk -v name="$1" '{ sub(/#.*/, "") } $1 == name { for (i = 2; i <= NF; i++) if ($i !~ /^known-issue(:|$)/) printf " %s", $i; found = 1 }
    END { exit !found }' "$tests"
}

# run_unit DIR RTL LINE: a unit test against the design sources in RTL
run_unit() {
  local dir=$1 rtl=$2 fields params="" args="" seed=1 word command
  read -r -a fields <<<"$3"
  for word in "${fields[@]:3:${#fields[@]}-4}"; do
    case $word in
      -G*) params+=" $word" ;;
      +seed=*) seed=${word#+seed=}; args+=" $word" ;;
      +*) args+=" $word" ;;
    esac
  done
  { [[ -z $defines ]] || echo "$defines"; sed "s#rtl/#$rtl/#g" "${fields[2]}"; } >"$dir/unit.f"
  command=$unit_template
  command=${command//\{top\}/${fields[1]}}
  command=${command//\{flist\}/$dir/unit.f}
  command=${command//\{seed\}/$seed}
  command=${command//\{params\}/$params}
  command=${command//\{plusargs\}/$args}
  command=${command//\{dir\}/$dir}
  echo "$command" >"$dir/command"
  local TIMEFORMAT='%R %U %S'
  { time timeout --kill-after=10 "$limit" bash -c "$command" </dev/null >"$dir/log" 2>&1; } 2>"$dir/time"
  local status=$?
  if ((status == 124 || status == 137)); then echo "time-out"
  elif grep -Eq ":[0-9]+:[0-9]*:? ?(error|%Error)|^%Error: .*\.sv:[0-9]+:[0-9]+:" "$dir/log"; then echo "build-error"
  elif ((status != 0)) || { [[ -n $fail_pattern ]] && grep -Eq "$fail_pattern" "$dir/log"; }; then echo "failed"
  else echo "passed"
  fi
}

# equivalent DIR RTL FILE ID: eqy proves the mutated module in RTL equal to
# the design's with the row's script dv/mutants/mID.eqy; prints equivalent,
# different or no-result
equivalent() {
  local dir=$1 rtl=$2 file=$3 id=$4 top equiv_template=dv/mutants/m$4.eqy
  [[ -r $equiv_template ]] || { echo "no-script"; return; }
  top=$(basename "$file" .sv)
  mkdir -p "$dir"
  { echo "+incdir+$PWD/rtl"; grep '\.sv$' rtl/mkl1.f | sed "s#^#$PWD/#"; } >"$dir/gold.f"
  { echo "+incdir+$rtl"; grep '\.sv$' rtl/mkl1.f | sed "s#^rtl/#$rtl/#"; } >"$dir/gate.f"
  sed "s#{top}#$top#g" "$equiv_template" >"$dir/equiv.eqy"
  (cd "$dir" && timeout --kill-after=10 "$equiv_limit" eqy -f -j "$equiv_jobs" equiv.eqy </dev/null >log 2>&1)
  local status=$?
  if ((status == 124 || status == 137)); then echo "time-out"
  elif ((status == 0)) && grep -q "Successfully proved designs equivalent" "$dir/log"; then echo "equivalent"
  elif grep -q "Failed to prove equivalence" "$dir/log"; then echo "different"
  else echo "no-result"
  fi
}

# prove DIR RTL FILE ID: SymbiYosys proves, on the mutated module in RTL, the
# property of the row's harness dv/mutants/mID_check.sv with its script
# dv/mutants/mID.sby. The property states that the changed line never
# matters where it is read, so the mutant is equivalent. A script that needs
# the units around the module reads the whole mutated copy from design.f.
# Prints equivalent, property-fails or no-result.
prove() {
  local dir=$1 rtl=$2 file=$3 id=$4 top harness=dv/mutants/m$4_check.sv script=dv/mutants/m$4.sby
  [[ -r $harness && -r $script ]] || { echo "no-script"; return; }
  top=$(basename "$file" .sv)
  mkdir -p "$dir"
  cp rtl/mkl1_pkg.sv rtl/mkl1_assert.svh "$dir/"
  { echo "+incdir+$rtl"; grep '\.sv$' rtl/mkl1.f | sed "s#^rtl/#$rtl/#"; } >"$dir/design.f"
  cp "$rtl/${file#rtl/}" "$dir/$top.sv"
  cp "$harness" "$dir/check.sv"
  sed "s#{top}#$top#g" "$script" >"$dir/equiv.sby"
  (cd "$dir" && timeout --kill-after=10 "$equiv_limit" sby -f equiv.sby </dev/null >log 2>&1)
  local status=$?
  if ((status == 124 || status == 137)); then echo "time-out"
  elif grep -q "DONE (PASS" "$dir/log"; then echo "equivalent"
  elif grep -q "DONE (FAIL" "$dir/log"; then echo "property-fails"
  else echo "no-result"
  fi
}

# run DIR RTL TEST: the test against the design sources in RTL; prints its status
run() {
  local dir=$1 rtl=$2 name=$3 args seed command line
  mkdir -p "$dir"
  if ! args=$(plusargs_of "$name"); then
    line=$(unit_line "$name") || { echo "unknown-test"; return; }
    run_unit "$dir" "$rtl" "$line"
    return
  fi
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  { [[ -z $defines ]] || echo "$defines"; sed "s#rtl/#$rtl/#g" rtl/mkl1.f; } >"$dir/design.f"
  sed "s#-f rtl/mkl1.f#-f $dir/design.f#" "$tb_list" >"$dir/tb.f"
  command=$template
  command=${command//\{top\}/mkl1_tb}
  command=${command//\{flist\}/$dir/tb.f}
  command=${command//\{seed\}/${seed:-1}}
  command=${command//\{params\}/}
  command=${command//\{plusargs\}/$args}
  command=${command//\{dir\}/$dir}
  echo "$command" >"$dir/command"
  local TIMEFORMAT='%R %U %S'
  { time timeout --kill-after=10 "$limit" bash -c "$command" </dev/null >"$dir/log" 2>&1; } 2>"$dir/time"
  local status=$?
  if ((status == 124 || status == 137)); then echo "time-out"
  elif ! grep -q "^test [A-Za-z0-9_]* seed" "$dir/log"; then echo "build-error"
  # The watchdog's own message, since a test's summary may name its limit
  elif grep -q "\] watchdog: " "$dir/log"; then echo "watchdog"
  elif ((status != 0)) || { [[ -n $fail_pattern ]] && grep -Eq "$fail_pattern" "$dir/log"; }; then echo "failed"
  else echo "passed"
  fi
}

# ROWS TO RUN
ids=()
while IFS=$'\t' read -r id file line kind operator old new test ci _; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  case $select in
    all) ids+=("$id") ;;
    ci) [[ $ci == yes || $ci == waived ]] && ids+=("$id") ;;
    *) [[ " $select " == *" $id "* ]] && ids+=("$id") ;;
  esac
done <"$table"
if ((${#ids[@]} == 0)); then
  echo "run_mutants: no row selected ($select)"
  echo "0 killed, 0 survived"
  exit 0
fi

# JOB POOL
# Every baseline, mutant run and equivalence proof is one job, MUTANT_JOBS
# at a time. A job writes its verdict to a file, and the verdicts are read
# in table order once every job has ended.
start_job() {
  local out=$1
  shift
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  mkdir -p "$(dirname "$out")"
  rm -f "$out"
  { "$@" >"$out.tmp"; mv "$out.tmp" "$out"; } &
}

# verdict FILE: a job's verdict, or no-result if it left none
verdict() {
  if [[ -s $1 ]]; then cat "$1"; else echo "no-result"; fi
}

# row ID: the row's fields, tab-separated
row() {
  awk -F'\t' -v id="$1" '$1 == id' "$table"
}

# PLANT EACH MUTANT
declare -A planted_at gone
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line kind operator old new test ci probe _ < <(row "$id")
  dir=$work/m$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! planted=$(python3 - "$dir/$file" "$line" "$old" "$new" "${probe:-}" <<'EOF'
import sys
path, number, old, new, probe = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1].strip() != old:
    # edits above the line move it, so the nearest line with its text is
    # taken; it is gone only if its text is nowhere
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if not places:
        sys.exit(1)
    number = min(places, key=lambda place: abs(place - number))
lines[number - 1] = lines[number - 1].replace(old, new, 1)

# A probe prints a line in every cycle in which its condition holds, so a
# run shows how often the fault acted. It goes into this copy alone.
if probe and probe != "-":
    end = max(index for index, text in enumerate(lines) if text.startswith("endmodule"))
    lines[end:end] = ["  always_ff @(posedge clk_i) begin",
                      f"    if (rst_ni && ({probe})) $display(\"probe: the fault acted at %0t\", $time);",
                      "  end", ""]
open(path, "w").write("\n".join(lines))
print(number)
EOF
  ); then
    gone[$id]=1
    continue
  fi
  planted_at[$id]=$planted
done

# START THE JOBS
# The equivalence proofs run longest, so they start first, then the
# baselines and the mutants' runs.
for id in "${ids[@]}"; do
  [[ -z ${gone[$id]:-} ]] || continue
  IFS=$'\t' read -r _ file _ _ _ _ _ test _ < <(row "$id")
  case $test in
    eqy) start_job "$work/m$id/verdict" equivalent "$work/m$id/equiv" "$work/m$id/rtl" "$file" "$id" ;;
    sby) start_job "$work/m$id/verdict" prove "$work/m$id/equiv" "$work/m$id/rtl" "$file" "$id" ;;
  esac
done
baselines=()
declare -A baseline_started
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ _ test _ < <(row "$id")
  [[ $test == eqy || $test == sby || -n ${baseline_started[$test]:-} ]] && continue
  baseline_started[$test]=1
  baselines+=("$test")
  start_job "$work/baseline/$test.verdict" run "$work/baseline/$test" rtl "$test"
done
for id in "${ids[@]}"; do
  [[ -z ${gone[$id]:-} ]] || continue
  IFS=$'\t' read -r _ file _ _ _ _ _ test _ < <(row "$id")
  [[ $test == eqy || $test == sby ]] && continue
  start_job "$work/m$id/verdict" run "$work/m$id/run" "$work/m$id/rtl" "$test"
done
wait

# REPORT IN TABLE ORDER
declare -A baseline
for test in "${baselines[@]}"; do
  baseline[$test]=$(verdict "$work/baseline/$test.verdict")
  echo "baseline $test: ${baseline[$test]}"
done

killed=0
survived=0
unjudged=0
proved=0
waived=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line kind operator old new test ci _ < <(row "$id")
  dir=$work/m$id
  if [[ -n ${gone[$id]:-} ]]; then
    echo "mutant $id ($file:$line): line gone, the row leaves the table"
    unjudged=$((unjudged + 1))
    continue
  fi
  [[ ${planted_at[$id]} == "$line" ]] || echo "mutant $id: planted at line ${planted_at[$id]} of $file, the table names line $line"
  result=$(verdict "$dir/verdict")
  if [[ $test == eqy || $test == sby ]]; then
    if [[ $result == equivalent ]]; then
      proved=$((proved + 1))
      echo "mutant $id ($file:$line, $operator): proved equivalent by $test"
    else
      unjudged=$((unjudged + 1))
      echo "mutant $id ($file:$line, $operator): no equivalence proof, $result, log $dir/equiv/log"
    fi
    continue
  fi
  if [[ ${baseline[$test]} != passed ]]; then
    echo "mutant $id ($file:$line): not judged, $test fails without it (${baseline[$test]})"
    unjudged=$((unjudged + 1))
    continue
  fi
  case $result in
    failed | watchdog)
      killed=$((killed + 1))
      echo "mutant $id ($file:$line, $operator): killed by $test ($result)" ;;
    passed)
      if [[ $ci == waived ]]; then
        waived=$((waived + 1))
        echo "mutant $id ($file:$line, $operator): survives $test, waived"
      else
        survived=$((survived + 1))
        echo "mutant $id ($file:$line, $operator): SURVIVED $test"
      fi ;;
    *)
      unjudged=$((unjudged + 1))
      echo "mutant $id ($file:$line, $operator): no kill, $result, log $dir/run/log" ;;
  esac
done

echo "$killed killed, $proved proved equivalent, $waived waived, $survived survived, $unjudged not judged"
((survived == 0 && unjudged == 0))
