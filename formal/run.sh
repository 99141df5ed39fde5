#!/bin/bash
# usage: run.sh BUILD CYCLES [name ...]
# proofs are the .sby files here, checks the Verilator testbenches in sim/
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
build=$1
cycles=$2
shift 2
rtl=$root/rtl
verilator=${VERILATOR:-verilator}

proofs=$(cd "$here" && ls *.sby | sed 's/\.sby$//')
checks=$(cd "$here/sim" && ls tb_*_props.sv | sed 's/^tb_//; s/_props\.sv$//')
if [ $# -gt 0 ]; then
  selected=" $* "
else
  selected=""
fi

passed=0
failed=0
mkdir -p "$build"

report() {
  printf '%-20s %-36s %-44s %5s s\n' "$1" "$2" "$3" "$4"
  case $3 in
    passed*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

wanted() {
  [ -z "$selected" ] || [[ $selected == *" $1 "* ]]
}

prove() {
  local name=$1 kind start status log result where
  kind=$(head -n 1 "$here/$name.sby" | sed 's/^# *//')
  start=$(date +%s)
  log=$build/$name.log
  (cd "$here" && sby -f -d "$build/$name" "$name.sby") > "$log" 2>&1
  status=$?
  where=$(grep -o 'failed assertion .*' "$log" | head -n 1 | sed 's/.* at //')
  case $status in
    0) result="passed" ;;
    2) result="failed at ${where:-?}" ;;
    4) result="undecided${where:+, induction fails at $where}" ;;
    8) result="undecided, time-out" ;;
    *) result="error, see $log" ;;
  esac
  report "$name" "$kind" "$result" $(($(date +%s) - start))
}

check() {
  local name=$1 start obj sources status result
  start=$(date +%s)
  obj=$build/sim/$name
  case $name in
    tag_array) sources="$rtl/ewh_pkg.sv $rtl/ewh_regfile_1r1w.sv $rtl/ewh_plru.sv $rtl/ewh_secded_enc.sv $rtl/ewh_secded_dec.sv $rtl/ewh_tag_array.sv" ;;
    secded) sources="$rtl/ewh_pkg.sv $rtl/ewh_secded_enc.sv $rtl/ewh_secded_dec.sv" ;;
    *) sources="$rtl/ewh_pkg.sv $rtl/ewh_$name.sv" ;;
  esac
  mkdir -p "$obj"
  if ! "$verilator" --binary --timing --assert -Wno-fatal -j 4 --top-module "tb_${name}_props" \
      -Mdir "$obj" -o "Vtb_${name}_props" $sources "$here/ewh_${name}_props.sv" \
      "$here/sim/tb_${name}_props.sv" > "$obj/build.log" 2>&1; then
    report "sim_$name" "Verilator, $cycles cycles" "error, see $obj/build.log" $(($(date +%s) - start))
    return
  fi
  "$obj/Vtb_${name}_props" +cycles="$cycles" +seed=1 > "$obj/run.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^$name: $cycles cycles" "$obj/run.log"; then
    result="passed"
  else
    result="failed, see $obj/run.log"
  fi
  report "sim_$name" "Verilator, $cycles cycles" "$result" $(($(date +%s) - start))
}

for name in $proofs; do
  if wanted "$name"; then
    prove "$name"
  fi
done
for name in $checks; do
  if wanted "sim_$name"; then
    check "$name"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
