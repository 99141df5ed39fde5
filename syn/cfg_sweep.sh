#!/bin/bash
# usage: cfg_sweep.sh BUILD
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
verilator=${VERILATOR:-verilator}
slang=${SLANG:-slang}

# one field changed at a time: field, a legal value that must pass, an illegal value that the
# elaboration checks must reject
fields="
MshrEntries 12 17
MshrTargets 4 1
MshrReserved 2 16
MshrActiveWindow 32 0
FillBuffers 2 0
WbEntries 4 9
TrackerEntries 4 1
MaxNesting 3 8
SigBits 512 1000
SigFilters 3 0
CounterWidth 16 33
ReserveWait 8 0
BudgetMin 32 300
BudgetMax 512 2048
"

passed=0
failed=0
mkdir -p "$build"

lint() {
  local dir=$1
  (cd "$dir" &&
    "$verilator" --lint-only -Wall --top-module ewh_l1d rtl/ewh_lint.vlt -f rtl/ewh_l1d.f &&
    "$slang" --top ewh_l1d -f rtl/ewh_l1d.f --error-limit=50 -Wextra) > "$dir/lint.log" 2>&1
}

run() {
  local field=$1 value=$2 expect=$3 dir
  dir=$build/$field-$value
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  cp "$root"/rtl/*.sv "$root"/rtl/*.f "$root"/rtl/*.vlt "$dir/rtl/"
  sed -i -E "s/^( *$field: )[0-9]+/\1$value/" "$dir/rtl/ewh_pkg.sv"
  if ! grep -qE "^ *$field: $value\b" "$dir/rtl/ewh_pkg.sv"; then
    printf '%-18s %6s  %-8s %s\n' "$field" "$value" "$expect" "failed, field not found"
    failed=$((failed + 1))
    return
  fi
  if lint "$dir"; then
    result=pass
  elif grep -q "$field must" "$dir/lint.log"; then
    result=rejected
  else
    result=error
  fi
  if [ "$result" = "$expect" ]; then
    printf '%-18s %6s  %-8s %s\n' "$field" "$value" "$expect" "passed"
    passed=$((passed + 1))
  else
    printf '%-18s %6s  %-8s %s\n' "$field" "$value" "$expect" "failed, $result, see $dir/lint.log"
    failed=$((failed + 1))
  fi
}

while read -r field legal illegal; do
  [ -n "$field" ] || continue
  run "$field" "$legal" pass
  run "$field" "$illegal" rejected
done <<< "$fields"

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
