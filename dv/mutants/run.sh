#!/bin/bash
# usage: run.sh [-t TABLE] [-b BUILD] [-j JOBS] [-m MINUTES] [ID ...]
#
# Applies each row of TABLE (default dv/mutants/mutants.tsv) to its own copy of
# the repository in BUILD/ID and runs the row's test there. A row is killed when
# the test fails, survived when it passes, 'no build' when the test does not
# build and 'time-out' past MINUTES of wall clock. Every test is also run once
# on an unchanged copy, and a row whose test fails there is reported as
# 'test fails unchanged'. A killed row passes. Any other outcome fails unless
# waived.txt names the row with a reason (at most two rows). A survivor that
# equivalent.txt names is run through eqy against the unchanged RTL, and passes
# only when eqy proves the two designs equivalent.
#
# JOBS (default 4) is the number of processes in all. Each row and each
# unchanged run builds and tests with two of them, and the runs of the
# top-level testbench, the longest builds, start first.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
build=${BUILD:-$root/build/mutants}
jobs=${JOBS:-4}
row_jobs=2
minutes=30

while getopts "t:b:j:m:" option; do
  case $option in
    t) table=$OPTARG ;;
    b) build=$OPTARG ;;
    j) jobs=$OPTARG ;;
    m) minutes=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
slots=$((jobs / row_jobs))
[ $slots -ge 1 ] || slots=1
mkdir -p "$build"
build=$(cd "$build" && pwd)

# copy of the tracked and untracked, not ignored files
copy_tree() {
  local destination=$1
  rm -rf "$destination"
  mkdir -p "$destination"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard |
    xargs -0 -I{} sh -c '[ -f "$1" ] && printf "%s\0" "$1"' _ {} |
    tar --null -T - -cf -) | tar -C "$destination" -xf -
}

# build and test in a copy; prints passes, fails, 'no build' or 'time-out'
run_test() {
  local tree=$1 test=$2 log=$3 status
  export JOBS=$row_jobs BUILD_JOBS=$row_jobs
  timeout -k 30 $((minutes * 60)) make -C "$tree/$test" BUILD="$tree/build" build > "$log" 2>&1
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "time-out"
    return
  elif [ $status -ne 0 ]; then
    echo "no build"
    return
  fi
  # A test of the known-failure list fails on the unchanged RTL too and cannot kill a row,
  # so the top-level runs leave those tests out.
  local tests=()
  if [ "$test" = dv ]; then
    grep -v -F -w -f <(awk '{print $1}' "$tree/dv/tests/known_failures.txt") \
      "$tree/dv/tests/tests.list" > "$tree/mutant_tests.list"
    tests=(TESTS="$tree/mutant_tests.list")
  fi
  EWH_STOP_ON_FAIL=1 timeout -k 30 $((minutes * 60)) make -C "$tree/$test" BUILD="$tree/build" \
    "${tests[@]}" test >> "$log" 2>&1
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "time-out"
  elif [ $status -ne 0 ]; then
    echo "fails"
  else
    echo "passes"
  fi
}

# replaces the old text on its line; a line that moved is found again as the
# nearest line within 50 that holds that text, else the row's line is gone
apply_row() {
  local file=$1 line=$2 old=$3 new=$4 found
  found=$(OLD=$old awk -v target="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > target ? NR - target : target - NR
      if (distance <= 50 && (best == "" || distance < best)) { best = distance; pick = NR; tie = 0 }
      else if (distance == best) { tie = 1 }
    }
    END { if (pick && !tie) print pick }' "$file")
  [ -n "$found" ] || return 3
  OLD=$old NEW=$new awk -v target="$found" '
    NR == target {
      at = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
    }
    { print }' "$file" > "$file.mutant" &&
    mv "$file.mutant" "$file"
}

# Sequential equivalence of the mutated unit and the unchanged one; prints the outcome.
# The file lists name their sources relative to the repository, so each side gets a list
# with absolute paths into its own tree. The nets that the row changes are left unmatched,
# because eqy would otherwise compare them by name and fail on them.
prove_equivalent() {
  local tree=$1 file=$2 nets=$3 top dir net
  top=$(basename "$file" .sv)
  dir=$tree/eqy
  mkdir -p "$dir"
  if cmp -s "$root/$file" "$tree/$file"; then
    echo "not proved, the mutated file equals the unchanged one"
    return
  fi
  sed -E "s|^([^-+#/ ].*)$|$root/\1|" "$root/rtl/ewh_l1d.f" > "$dir/gold.f"
  sed -E "s|^([^-+#/ ].*)$|$tree/\1|" "$tree/rtl/ewh_l1d.f" > "$dir/gate.f"
  cat > "$dir/row.eqy" <<EOT
[gold]
read_slang -DSYNTHESIS -f $dir/gold.f --top $top
prep -top $top
async2sync

[gate]
read_slang -DSYNTHESIS -f $dir/gate.f --top $top
prep -top $top
async2sync

[match $top]
EOT
  for net in ${nets//,/ }; do
    [ "$net" = - ] || echo "gold-nomatch $net" >> "$dir/row.eqy"
  done
  cat >> "$dir/row.eqy" <<EOT

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc yices
EOT
  if ! grep -q "$tree/$file" "$dir/gate.f"; then
    echo "not proved, $file is not in the gate's file list"
    return
  fi
  (cd "$root" && timeout -k 30 $((minutes * 60)) eqy -j "$row_jobs" -f "$dir/row.eqy" -d "$dir/run") > "$dir/eqy.log" 2>&1
  if grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "equivalent (eqy)"
  else
    echo "survived, not proved equivalent by eqy"
  fi
}

# the unchanged run of the row's test is judged when every run has ended
run_row() {
  local id=$1 file line class old new test tree start outcome nets
  IFS=$'\t' read -r _ file line class old new test < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  tree=$build/$id
  start=$(date +%s)
  copy_tree "$tree"
  if ! apply_row "$tree/$file" "$line" "$old" "$new"; then
    outcome="line gone"
  else
    outcome=$(run_test "$tree" "$test" "$tree/test.log")
    case $outcome in
      fails) outcome="killed" ;;
      passes) outcome="survived" ;;
    esac
    nets=$(awk -v id="$id" '$1 == id { print $2 }' "$here/equivalent.txt" 2> /dev/null)
    if [ "$outcome" = survived ] && [ -n "$nets" ]; then
      outcome=$(prove_equivalent "$tree" "$file" "$nets")
    fi
  fi
  printf '%s\t%s\t%s\n' "$outcome" "$test" "$(($(date +%s) - start))" > "$build/$id.result"

  # a row's build takes a few hundred megabytes; its log stays
  rm -rf "$tree/build"
}

export -f copy_tree run_test apply_row prove_equivalent run_row
export root table build minutes here row_jobs

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep -v '^#' "$table" | tail -n +2 | cut -f 1)
fi

# each test once on an unchanged copy
run_baseline() {
  local test=$1 name
  name=$(echo "$test" | tr / _)
  copy_tree "$build/baseline/$name.tree"
  run_test "$build/baseline/$name.tree" "$test" "$build/baseline/$name.log" > "$build/baseline/$name"
  rm -rf "$build/baseline/$name.tree"
}
export -f run_baseline

# One queue of unchanged runs and rows. The top-level testbench takes the longest to build
# and to run, so its runs go first, to avoid a long build at the tail.
run_job() {
  case $1 in
    baseline:*) run_baseline "${1#baseline:}" ;;
    *) run_row "$1" ;;
  esac
}
export -f run_job

rm -rf "$build"/*.result "$build/baseline"
mkdir -p "$build/baseline"
tests=$(for id in "${ids[@]}"; do
  awk -F '\t' -v id="$id" '$1 == id { print $7 }' "$table"
done | sort -u)
{
  for test in $tests; do
    [ "$test" = dv ] && echo "baseline:$test"
  done
  for id in "${ids[@]}"; do
    awk -F '\t' -v id="$id" '$1 == id && $7 == "dv" { print $1 }' "$table"
  done
  for test in $tests; do
    [ "$test" = dv ] || echo "baseline:$test"
  done
  for id in "${ids[@]}"; do
    awk -F '\t' -v id="$id" '$1 == id && $7 != "dv" { print $1 }' "$table"
  done
} | xargs -P "$slots" -I{} bash -c 'run_job "$1"' _ {}

# a row whose test fails unchanged has no verdict of its own
for id in "${ids[@]}"; do
  test=$(awk -F '\t' -v id="$id" '$1 == id { print $7 }' "$table")
  [ -f "$build/$id.result" ] || printf 'no result\t%s\t0\n' "$test" > "$build/$id.result"
  IFS=$'\t' read -r outcome _ seconds < "$build/$id.result"
  if [ "$outcome" != "line gone" ] &&
    [ "$(cat "$build/baseline/$(echo "$test" | tr / _)" 2> /dev/null)" != "passes" ]; then
    printf 'test fails unchanged\t%s\t%s\n' "$test" "$seconds" > "$build/$id.result"
  fi
done

# waivers: ID and reason, at most two
declare -A waived
count=0
if [ -f "$here/waived.txt" ]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    count=$((count + 1))
    if [ -z "$reason" ] || [ $count -gt 2 ]; then
      echo "waived.txt: $id is not waived, a waiver needs a reason and at most two are allowed"
      continue
    fi
    waived[$id]=$reason
  done < "$here/waived.txt"
fi

passed=0
failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line class _ _ test < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r outcome _ seconds < "$build/$id.result"
  verdict=$outcome
  if [ "$outcome" = "killed" ] || [ "$outcome" = "equivalent (eqy)" ]; then
    passed=$((passed + 1))
  elif [ -n "${waived[$id]:-}" ]; then
    verdict="$outcome, waived: ${waived[$id]}"
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-4s %-32s %-9s %-24s %-28s %5s s\n' "$id" "$file:$line" "$class" "$test" "$verdict" "$seconds"
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
