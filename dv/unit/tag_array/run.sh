#!/bin/bash
# Arguments are passed to make, for example
# BUILD_DIR=/tmp/tag_array PKG=/path/ewh_pkg.sv SEED=3.
set -u
here=$(cd "$(dirname "$0")" && pwd)
seed=1
for argument in "$@"; do
  case $argument in
    SEED=*) seed=${argument#SEED=} ;;
  esac
done

if ! make -s -C "$here" build "$@"; then
  echo "0 passed, 1 failed"
  exit 1
fi
build_dir=$(make -s -C "$here" print-build-dir "$@")
log=$build_dir/run.log

"$build_dir/Vtb_tag_array" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+quiet \
  > "$log" 2>&1
status=$?
pattern='^[0-9]+ passed, [0-9]+ failed$'
grep -Ev "$pattern" "$log"
summary=$(grep -E "$pattern" "$log" | tail -n 1)
if [ -z "$summary" ]; then
  summary="0 passed, 1 failed"
fi
echo "$summary"
if [ $status -ne 0 ] || [[ $summary != *" 0 failed" ]]; then
  exit 1
fi
