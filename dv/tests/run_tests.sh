#!/bin/bash
# usage: run_tests.sh SIM TEST_LIST KNOWN_FAILURES LOG_DIR
# JOBS tests run at once (default nproc); the summary follows the list order.
# With COVERAGE_DATA set, a coverage-instrumented SIM writes COVERAGE_DATA/NAME.dat.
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

# one test: its log, then its result line in LOG_DIR/NAME.result
run_one() {
  local name=$1 seed=$2 args=$3 log start status seconds first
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
  if [[ $status -eq 0 ]] && grep -q "^TEST PASSED $name\$" "$log" && ! grep -q "%Error" "$log"; then
    echo "PASS  $name (seed $seed, ${seconds}s)" > "$logs/$name.result"
    return
  fi
  first=$(grep -m1 -E "^ERROR" "$log" || grep -m1 -E "%Error|TEST FAILED" "$log")
  first=$(echo "$first" | cut -c1-240)
  if grep -q "^$name " "$known" 2>/dev/null; then
    echo "KNOWN $name (seed $seed, ${seconds}s): $first" > "$logs/$name.result"
  else
    echo "FAIL  $name (seed $seed, ${seconds}s): $first" > "$logs/$name.result"
  fi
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
