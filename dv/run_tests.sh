#!/usr/bin/env bash
set -uo pipefail
shopt -u patsub_replacement 2>/dev/null || true

lists=("$@")
((${#lists[@]} > 0)) || lists=(dv/tests.list)
template=${SIM_CMD:-}
fail_pattern=${SIM_FAIL:-}
work=$(realpath -m "${TEST_DIR:-build/tests}")
jobs=${TEST_JOBS:-2}
limit=${TEST_TIMEOUT:-600}
filter=${TEST_FILTER:-}
first=${TEST_FIRST:-}  # names of long tests, started first in this order
times=${TEST_TIMES:-}  # "name seconds" lines of an earlier run
sim=${TEST_SIM:-}      # simulator of this run, for marks that name one

if [[ -z $template ]]; then
  echo "run_tests: no simulator command given (SIM_CMD)" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
for list in "${lists[@]}"; do
  if [[ ! -r $list ]]; then
    echo "run_tests: test list $list is missing" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# READ THE LISTS
names=()
tops=()
flists=()
params=()
plusargs=()
seeds=()
expects=()
bad_lines=()
declare -A seen

read_list() {
  local list=$1
  local line_number=0
  local line fields count name expect word seed malformed test_params test_plusargs
  while IFS= read -r line || [[ -n $line ]]; do
    line_number=$((line_number + 1))
    line=${line%%#*}
    read -r -a fields <<<"$line"
    count=${#fields[@]}
    ((count == 0)) && continue

    if ((count < 4)); then
      bad_lines+=("$list line $line_number: expected name, top, file list, arguments and expectation")
      continue
    fi
    name=${fields[0]}
    expect=${fields[count - 1]}
    # A name may hold one folder, as in top/hit_miss, to keep two kinds of
    # run apart under one TEST_DIR.
    if [[ ! $name =~ ^[A-Za-z0-9_][A-Za-z0-9_.-]*(/[A-Za-z0-9_][A-Za-z0-9_.-]*)?$ || -n ${seen[$name]:-} ]]; then
      bad_lines+=("$list line $line_number: test name '$name' is malformed or repeated")
      continue
    fi
    # known-issue:NAME holds in simulator NAME only, and elsewhere the test
    # must pass.
    case $expect in
      pass | known-issue) ;;
      known-issue:?*)
        if [[ -z $sim ]]; then
          bad_lines+=("$list line $line_number: expectation '$expect' names a simulator, and TEST_SIM is not set")
          continue
        fi
        [[ ${expect#known-issue:} == "$sim" ]] && expect=known-issue || expect=pass
        ;;
      *)
        bad_lines+=("$list line $line_number: expectation '$expect' is neither pass, known-issue nor known-issue:SIM")
        continue
        ;;
    esac

    test_params=""
    test_plusargs=""
    seed=1
    malformed=""
    for word in "${fields[@]:3:count-4}"; do
      case $word in
        -) ;;
        +seed=*)
          seed=${word#+seed=}
          test_plusargs+=" $word"
          [[ $seed =~ ^[0-9]+$ ]] || malformed=$word
          ;;
        +*) test_plusargs+=" $word" ;;
        -G*=*) test_params+=" $word" ;;
        *) malformed=$word ;;
      esac
    done
    if [[ -n $malformed ]]; then
      bad_lines+=("$list line $line_number: argument '$malformed' is neither +plusarg nor -GName=Value")
      continue
    fi

    seen[$name]=1
    [[ -n $filter && ! $name =~ $filter ]] && continue
    names+=("$name")
    tops+=("${fields[1]}")
    flists+=("${fields[2]}")
    params+=("$test_params")
    plusargs+=("$test_plusargs")
    seeds+=("$seed")
    expects+=("$expect")
  done <"$list"
}

for list in "${lists[@]}"; do
  read_list "$list"
done

total=${#names[@]}

# RUN ONE TEST
run_one() {
  local index=$1
  local dir=$work/${names[index]}
  local command=$template
  rm -rf "$dir"
  mkdir -p "$dir"
  command=${command//\{top\}/${tops[index]}}
  command=${command//\{flist\}/${flists[index]}}
  command=${command//\{seed\}/${seeds[index]}}
  command=${command//\{params\}/${params[index]}}
  command=${command//\{plusargs\}/${plusargs[index]}}
  command=${command//\{dir\}/$dir}
  echo "$command" >"$dir/command"

  local status=0
  if [[ ! -r ${flists[index]} ]]; then
    echo "file list ${flists[index]} is missing" >"$dir/log"
    status=2
  else
    local TIMEFORMAT='%R %U %S'
    { time timeout --kill-after=10 "$limit" bash -c "$command" </dev/null >"$dir/log" 2>&1; } 2>"$dir/time"
    status=$?
  fi
  echo "$status" >"$dir/status.tmp"
  mv "$dir/status.tmp" "$dir/status"
}

# REPORT ONE TEST
passed=0
failed=0
unexpected=0
known_failures=()

report() {
  local index=$1
  local name=${names[index]}
  local dir=$work/$name
  local status wall user system took=""
  local reason=""
  status=$(<"$dir/status")
  if read -r wall user system 2>/dev/null <"$dir/time"; then
    took=$(awk -v w="$wall" -v u="$user" -v s="$system" 'BEGIN { printf " (%.0f s, %.0f s CPU)", w, u + s }')
  fi

  if ((status == 124 || status == 137)); then
    reason="timed out after ${limit} s"
  elif ((status != 0)); then
    reason="exit $status"
  elif [[ -n $fail_pattern ]] && grep -Eq "$fail_pattern" "$dir/log"; then
    reason="error reported in the log"
  fi

  if [[ -z $reason ]]; then
    passed=$((passed + 1))
    if [[ ${expects[index]} == known-issue ]]; then
      echo "PASS   $name$took (listed as a known issue, now passes)"
    else
      echo "PASS   $name$took"
    fi
    return
  fi

  failed=$((failed + 1))
  if [[ ${expects[index]} == known-issue ]]; then
    known_failures+=("$name")
    echo "KNOWN  $name fails as listed: $reason$took"
  else
    unexpected=$((unexpected + 1))
    echo "FAIL   $name: $reason$took, log $dir/log"
    local first_error=""
    [[ -n $fail_pattern ]] && first_error=$(grep -Em1 "$fail_pattern" "$dir/log")
    [[ -z $first_error ]] && first_error=$(tail -n 1 "$dir/log")
    [[ -n $first_error ]] && echo "       $first_error"
  fi
}

# RUN TEST_JOBS AT A TIME
# The tests of TEST_FIRST start first, then those that TEST_TIMES names,
# longest first, so that a long test does not start last and set the time
# alone. The rest follow in list order. Results are reported in list order.
for message in "${bad_lines[@]}"; do
  echo "FAIL   $message"
  failed=$((failed + 1))
  unexpected=$((unexpected + 1))
done

mkdir -p "$work"
next=0
report_finished() {
  while ((next < total)) && [[ -f $work/${names[next]}/status ]]; do
    report "$next"
    next=$((next + 1))
  done
}

order=()
declare -A started position
for ((index = 0; index < total; index++)); do
  position[${names[index]}]=$index
done
start_first() {
  local name index
  for name in "$@"; do
    index=${position[$name]:-}
    [[ -n $index && -z ${started[$index]:-} ]] || continue
    order+=("$index")
    started[$index]=1
  done
}
# shellcheck disable=SC2086
start_first $first
if [[ -n $times && -r $times ]]; then
  start_first $(sort -k2,2gr "$times" | cut -d' ' -f1)
fi
for ((index = 0; index < total; index++)); do
  [[ -n ${started[$index]:-} ]] || order+=("$index")
  rm -f "$work/${names[index]}/status"
done
for index in "${order[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
    report_finished
  done
  run_one "$index" &
  report_finished
done
wait
report_finished

if ((total == 0)) && [[ -z ${TEST_ALLOW_EMPTY:-} ]]; then
  echo "run_tests: no test selected from ${lists[*]}" >&2
  unexpected=$((unexpected + 1))
fi
if ((${#known_failures[@]} > 0)); then
  echo "known issues that failed: ${known_failures[*]}"
fi
echo "$passed passed, $failed failed"
((unexpected == 0))
