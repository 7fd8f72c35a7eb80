#!/usr/bin/env bash
set -uo pipefail

dir=$1
list=$2
limit=$3
jobs=${4:-$(nproc)}
first=${FORMAL_FIRST:-}  # the longest tasks, started ahead of the list order

tasks=()
expects=()
while IFS= read -r line || [[ -n $line ]]; do
  line=${line%%#*}
  read -r -a fields <<<"$line"
  ((${#fields[@]} == 0)) && continue
  if ((${#fields[@]} != 2)) || [[ ${fields[1]} != pass && ${fields[1]} != known-issue ]]; then
    echo "run_proofs: $list: cannot read '$line'" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
  tasks+=("${fields[0]}")
  expects+=("${fields[1]}")
done <"$list"

# RUN
run_task() {
  local task=$1
  local TIMEFORMAT='%R %U %S'
  # Each task runs in a folder of its own, so tasks that run side by side
  # never share the tool's status database.
  mkdir -p "$dir/$task.run"
  cp "$dir/mkl1.sby" "$dir/files.f" "$dir/$task.run/"
  { time (cd "$dir/$task.run" && timeout "$limit" sby -f mkl1.sby "$task" >"../$task.log" 2>&1); } 2>"$dir/$task.time"
}
export -f run_task
export dir limit

# The tasks of FORMAL_FIRST start first, in the order given, so that the
# longest proof does not start last and set the time alone.
{
  for task in $first; do
    [[ " ${tasks[*]} " == *" $task "* ]] && echo "$task"
  done
  for task in "${tasks[@]}"; do
    [[ " $first " == *" $task "* ]] || echo "$task"
  done
} | xargs -P "$jobs" -I{} bash -c 'run_task {}'

# REPORT
# Only a DONE (PASS) line passes. A time-out, an undecided proof or a missing
# log counts as a failure.
passed=0
failed=0
known=0
for i in "${!tasks[@]}"; do
  task=${tasks[i]}
  log=$dir/$task.log
  seconds="?"
  cpu="?"
  if read -r wall user system 2>/dev/null <"$dir/$task.time"; then
    seconds=$(awk -v w="$wall" 'BEGIN { printf "%.0f", w }')
    cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')
  fi
  result=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)' "$log" 2>/dev/null | tail -n 1 | sed 's/DONE (//')
  [[ -z $result ]] && result="NO RESULT"
  engine=$(grep -oE 'engine_0 \([^)]*\) returned' "$log" 2>/dev/null | tail -n 1 | sed 's/ returned//')
  depth=$(grep -oE '(-t|-F) [0-9]+' "$log" 2>/dev/null | head -n 1 | awk '{print $2}')
  if [[ $engine == *pdr* ]]; then
    depth=unbounded
  elif grep -q 'successful proof by k-induction' "$log" 2>/dev/null; then
    depth="unbounded by induction of depth ${depth:-?}"
  else
    depth="depth ${depth:-?}"
  fi
  detail="${engine:-no engine result}, $depth, ${seconds} s, ${cpu} s CPU"
  if [[ $result == PASS && ${expects[i]} == pass ]]; then
    echo "  pass         $task ($detail)"
    grep -oE 'Reached cover statement in step [0-9]+ at [^ ]+: [A-Za-z_.]+' "$log" 2>/dev/null |
      sed -E 's/Reached cover statement in step ([0-9]+) at [^ ]+: (.*)/\2 at step \1/' | sed 's/^/               /'
    passed=$((passed + 1))
  elif [[ $result == FAIL && ${expects[i]} == known-issue ]]; then
    echo "  known-issue  $task fails as listed ($detail)"
    failed=$((failed + 1))
    known=$((known + 1))
  else
    echo "  FAIL         $task: $result, expected ${expects[i]} ($detail, $log)"
    grep -E 'failed assertion|Assert failed|Unreached' "$log" 2>/dev/null | head -n 5 | sed 's/^/               /'
    failed=$((failed + 1))
  fi
done
# A known-issue proof that fails is counted as failed, as the tests count
# theirs, and does not fail the run.
echo "$passed passed, $failed failed"
((failed == known))
