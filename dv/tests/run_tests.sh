#!/bin/bash
# usage: run_tests.sh SIM TEST_LIST KNOWN_FAILURES LOG_DIR
# JOBS tests run at once (default nproc); the summary follows the list order.
# With COVERAGE_DATA set, a coverage-instrumented SIM writes COVERAGE_DATA/NAME.dat.
# A test of KNOWN_FAILURES is KNOWN only when it ends with its own verdict and every ERROR
# line that it prints matches the line's expected error in full. Any other failure is FAIL.
sim=$1
list=$2
known=$3
logs=$4
jobs=${JOBS:-$(nproc)}
stop_on_fail=${EWH_STOP_ON_FAIL:-0}
# Wall-clock limit of one test. The testbench's own cycle watchdog catches a hang first. The
# longest tests of the CI list (the short every-counter fairness runs) take about 170 s on the
# plain model of a loaded 8-core machine, and a few times that on the coverage model on 2 cores.
# make fairness gives its long windows more.
seconds_limit=${TEST_SECONDS:-1200}
coverage_data=${COVERAGE_DATA:-}
mkdir -p "$logs"

names=()
seeds=()
arguments=()
while read -r name seed args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  seeds+=("$seed")
  arguments+=("$args")
done < "$list"

# known failures, one a line: name, expected error (extended regex) and reason, tab-separated
declare -A expected
declare -A malformed
if [[ -f $known ]]; then
  while IFS=$'\t' read -r name pattern reason; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    grep -q -E -e "$pattern" <<< "" 2> /dev/null
    valid=$?
    if [[ -z $pattern || -z $reason || $valid -eq 2 ]]; then
      malformed[$name]=1
    else
      expected[$name]=$pattern
    fi
  done < "$known"
fi

# The first ERROR line that the expected error does not match, or a note on why the run ended
# some other way. Nothing is printed when the failure is the expected one.
unexpected_failure() {
  local name=$1 status=$2 log=$3 pattern=${expected[$1]} line
  if [[ -n ${malformed[$name]:-} ]]; then
    echo "its line in $(basename "$known") lacks a valid expected error or the reason"
  elif [[ $status -eq 124 ]]; then
    echo "timeout after ${seconds_limit}s"
  elif [[ $status -ne 0 ]]; then
    echo "exit status $status"
  elif ! grep -q "^TEST FAILED $name " "$log"; then
    echo "no verdict in the log"
  elif grep -q "%Error" "$log"; then
    grep -m1 "%Error" "$log"
  elif ! grep -q "^ERROR" "$log"; then
    echo "no ERROR line"
  else
    while IFS= read -r line; do
      if ! printf '%s\n' "$line" | grep -q -x -E -e "$pattern"; then
        echo "$line"
        return
      fi
    done < <(grep "^ERROR" "$log")
  fi
}

# one test: its log, then its result line in LOG_DIR/NAME.result
run_one() {
  local name=$1 seed=$2 args=$3 log start status seconds first listed
  log="$logs/$name.log"
  [[ -n $coverage_data ]] && args="$args +verilator+coverage+file+$coverage_data/$name.dat"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$seconds_limit" "$sim" +test="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 $args > "$log" 2>&1 &
  echo $! > "$logs/$name.pid"
  wait $!
  status=$?
  rm -f "$logs/$name.pid"
  seconds=$(($(date +%s) - start))
  listed=
  [[ -n ${expected[$name]:-}${malformed[$name]:-} ]] && listed=1
  if [[ $status -eq 0 ]] && grep -q "^TEST PASSED $name\$" "$log" && ! grep -q "%Error" "$log"; then
    if [[ -n $listed ]]; then
      echo "PASS  $name (seed $seed, ${seconds}s), listed in $(basename "$known") and can leave it" > "$logs/$name.result"
    else
      echo "PASS  $name (seed $seed, ${seconds}s)" > "$logs/$name.result"
    fi
    return
  fi
  if [[ -n $listed ]]; then
    first=$(unexpected_failure "$name" "$status" "$log" | cut -c1-240)
    if [[ -z $first ]]; then
      first=$(grep -m1 "^ERROR" "$log" | cut -c1-240)
      echo "KNOWN $name (seed $seed, ${seconds}s): $first" > "$logs/$name.result"
      return
    fi
  else
    first=$(grep -m1 -E "^ERROR" "$log" || grep -m1 -E "%Error|TEST FAILED" "$log")
    [[ -z $first && $status -eq 124 ]] && first="timeout after ${seconds_limit}s"
    [[ -z $first ]] && first="exit status $status, no verdict in the log"
    first=$(echo "$first" | cut -c1-240)
  fi
  echo "FAIL  $name (seed $seed, ${seconds}s): $first" > "$logs/$name.result"
}

for name in "${names[@]}"; do
  rm -f "$logs/$name.result" "$logs/$name.pid"
done

# a planted fault needs only one failing test, so EWH_STOP_ON_FAIL=1 ends the run at the
# first unexpected failure and stops the tests still running
declare -A running
stopped=0
next=0
while [[ $next -lt ${#names[@]} || ${#running[@]} -gt 0 ]]; do
  while [[ $stopped -eq 0 && $next -lt ${#names[@]} && ${#running[@]} -lt $jobs ]]; do
    run_one "${names[$next]}" "${seeds[$next]}" "${arguments[$next]}" &
    running[$!]=${names[$next]}
    next=$((next + 1))
  done
  [[ ${#running[@]} -eq 0 ]] && break
  wait -n
  for pid in "${!running[@]}"; do
    kill -0 "$pid" 2> /dev/null && continue
    wait "$pid" 2> /dev/null
    if [[ $stop_on_fail == 1 ]] && grep -q "^FAIL" "$logs/${running[$pid]}.result" 2> /dev/null; then
      stopped=1
    fi
    unset "running[$pid]"
  done
  if [[ $stopped -eq 1 ]]; then
    # the shell of a test goes first, so that a stopped test writes no result
    for pid in "${!running[@]}"; do
      kill "$pid" 2> /dev/null
      kill "$(cat "$logs/${running[$pid]}.pid" 2> /dev/null)" 2> /dev/null
      wait "$pid" 2> /dev/null
      unset "running[$pid]"
    done
  fi
done

passed=0
failed=0
unexpected=0
for name in "${names[@]}"; do
  [[ -f "$logs/$name.result" ]] || continue
  line=$(cat "$logs/$name.result")
  echo "$line"
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    KNOWN*) failed=$((failed + 1)) ;;
    *)
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
      ;;
  esac
  # like a serial run, the summary ends at the first unexpected failure
  [[ $stop_on_fail == 1 && $unexpected -gt 0 ]] && break
done
echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
