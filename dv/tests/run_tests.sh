#!/bin/bash
# usage: run_tests.sh SIM TEST_LIST KNOWN_FAILURES LOG_DIR
sim=$1
list=$2
known=$3
logs=$4
mkdir -p "$logs"
passed=0
failed=0
unexpected=0
while read -r name seed args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$logs/$name.log"
  start=$(date +%s)
  timeout 300 "$sim" +test="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 $args > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [[ $status -eq 0 ]] && grep -q "^TEST PASSED $name\$" "$log" && ! grep -q "%Error" "$log"; then
    passed=$((passed + 1))
    echo "PASS  $name (seed $seed, ${seconds}s)"
  else
    failed=$((failed + 1))
    first=$(grep -m1 -E "^ERROR" "$log" || grep -m1 -E "%Error|TEST FAILED" "$log")
    first=$(echo "$first" | cut -c1-240)
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "KNOWN $name (seed $seed, ${seconds}s): $first"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name (seed $seed, ${seconds}s): $first"
      # a planted fault needs only one failing test
      [[ "${EWH_STOP_ON_FAIL:-0}" == 1 ]] && break
    fi
  fi
done < "$list"
echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
