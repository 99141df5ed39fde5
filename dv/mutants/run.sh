#!/bin/bash
# usage: run.sh [-t TABLE] [-b BUILD] [-j JOBS] [-m MINUTES] [-u LOG] [-U DIR] [ID ...]
#        run.sh -f LIST
#
# Applies each row of TABLE (default dv/mutants/mutants.tsv) to its own copy of
# the repository in BUILD/ID and runs the row's test there. A row is killed when
# the test fails, survived when it passes, 'no build' when the test does not
# build and 'time-out' past MINUTES of wall clock. Every test is also run once
# on an unchanged copy, and a row whose test fails there is reported as
# 'test fails unchanged'. A killed row passes. Any other outcome fails unless
# waived.txt names the row with a reason (at most two rows). A run of the
# whole table leaves waived rows out and reports them as not run, because they
# pass whatever their outcome; a waived row named on the command line runs. A row that
# equivalent.txt names is first run through eqy against the unchanged RTL and
# passes when eqy proves the two designs equivalent; otherwise its test runs as
# for any other row.
#
# JOBS (default 4) is the number of processes in all. A run of the top-level
# testbench builds and tests with half of them (at least two), any other run
# with two. Runs start in queue order while their processes fit, those of the
# top-level testbench first, and of each testbench the rows that waived.txt or
# equivalent.txt name first. A top-level row runs the tests named in the table's
# optional eighth column first, then the others, shortest first.
#
# LOG is the output of the top-level suite (make -C dv test) on this tree. It
# stands for the unchanged top-level run when LOG.tree holds what 'run.sh -f'
# printed for the same tree and test list before and after that run, and LOG
# has the result of every test of the list at its seed. Its test times then
# order the tests of the top-level rows. While LOG.pending exists, the suite is
# still running: the unit rows then go first, and the top-level runs wait for
# LOG and start when LOG.pending is gone. In the same way DIR/NAME.status,
# the exit status of make -C dv/unit/NAME test, stands for the unchanged run of
# that unit testbench when DIR/units.tree holds the fingerprint from before and
# after those runs. '-f LIST' prints the fingerprint of the tree and of LIST.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
build=${BUILD:-$root/build/mutants}
jobs=${JOBS:-4}
row_jobs=2
minutes=30
unchanged_log=
unit_results=
fingerprint_list=

while getopts "t:b:j:m:u:U:f:" option; do
  case $option in
    t) table=$OPTARG ;;
    b) build=$OPTARG ;;
    j) jobs=$OPTARG ;;
    m) minutes=$OPTARG ;;
    u) unchanged_log=$(cd "$(dirname "$OPTARG")" && pwd)/$(basename "$OPTARG") ;;
    U) unit_results=$(cd "$OPTARG" && pwd) ;;
    f) fingerprint_list=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

# files that copy_tree copies, by path, mode and contents
tree_files() {
  (cd "$root" && git ls-files -z --cached --others --exclude-standard |
    while IFS= read -r -d '' name; do
      [ -f "$name" ] && printf '%s\0' "$name"
    done | LC_ALL=C sort -z)
}
fingerprint() {
  local list=$1 tree
  tree=$(tree_files | (cd "$root" && xargs -0 -r sh -c 'stat -c "%a %n" "$@"; sha256sum "$@"' _) |
    sha256sum | cut -d ' ' -f 1)
  echo "tree $tree list $(sha256sum < "$list" | cut -d ' ' -f 1)"
}
if [ -n "$fingerprint_list" ]; then
  fingerprint "$fingerprint_list"
  exit
fi
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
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

# The top-level tests that a row names run first, then the others, shortest first where
# the unchanged run measured them, and the unmeasured ones last. Most rows are killed, and
# a short test reaches its failure sooner. The order changes only how soon a killed row
# stops.
order_tests() {
  local first=$1 seconds=$build/baseline/dv.seconds
  awk -v first="$first" -v seconds_file="$seconds" '
    BEGIN {
      count = split(first, names, ",")
      for (i = 1; i <= count; i++) rank[names[i]] = i
      while ((getline line < seconds_file) > 0) {
        split(line, field, " ")
        seconds[field[1]] = field[2]
      }
    }
    /^#/ || NF == 0 { next }
    $1 in rank { printf "0\t%d\t%d\t%s\n", rank[$1], NR, $0; next }
    $1 in seconds { printf "1\t%d\t%d\t%s\n", seconds[$1], NR, $0; next }
    { printf "2\t0\t%d\t%s\n", NR, $0 }' |
    sort -t $'\t' -k1,1n -k2,2n -k3,3n | cut -f 4-
}

# A row builds with one C++ file per class (OUTPUT_GROUPS=0), so that the compiler cache
# serves every file that its line leaves alone. Verilator writes the source paths into
# those files, so each copy is mounted at one fixed path in a mount namespace of its own
# while it builds and tests. Without unshare it stays in place.
row_mount=$build/row
mkdir -p "$row_mount"
unshare -m true 2> /dev/null || row_mount=
in_copy() {
  local tree=$1 seconds=$2
  shift 2
  if [ -n "$row_mount" ]; then
    timeout -k 30 "$seconds" unshare -m sh -c 'mount --bind "$0" "$1" && shift && exec "$@"' \
      "$tree" "$row_mount" "$@"
  else
    timeout -k 30 "$seconds" "$@"
  fi
}

# build and test in a copy; prints passes, fails, 'no build' or 'time-out'
run_test() {
  local tree=$1 test=$2 log=$3 first=${4:-} status at=${row_mount:-$1}
  export JOBS=$row_jobs BUILD_JOBS=$row_jobs OUTPUT_GROUPS=0
  in_copy "$tree" $((minutes * 60)) make -C "$at/$test" BUILD="$at/build" build > "$log" 2>&1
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
      "$tree/dv/tests/tests.list" | order_tests "$first" > "$tree/mutant_tests.list"
    tests=(TESTS="$at/mutant_tests.list")
  fi
  in_copy "$tree" $((minutes * 60)) env EWH_STOP_ON_FAIL=1 make -C "$at/$test" BUILD="$at/build" \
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
# because eqy would otherwise compare them by name and fail on them. A net written +name is
# kept matched but bound, so that the partitions reading it also hold its driver.
#
# No row changes the RAM and register-file wrappers, so both sides read the same empty
# stub of each and eqy compares only the logic around them. The bits of a net form one
# partition, to avoid thousands of runs on the unchanged logic. Every partition goes to abc
# pdr, which proves without a depth bound and finds the invariant that an unmatched register
# read only under a matched enable needs. Sat is left out because it does not return on the
# largest partitions (the next state of every line), whatever its timeout.
stub_wrappers() {
  local list=$1 dir=$2 file wrapper
  for file in rtl/ewh_regfile_1r1w.sv rtl/ewh_sram_1rw.sv; do
    wrapper=$(basename "$file")
    awk '{ print } /^\);/ { print "endmodule"; exit }' "$root/$file" > "$dir/$wrapper"
    sed -i -E "s|^/.*/$file\$|$dir/$wrapper|" "$list"
  done
}

prove_equivalent() {
  local tree=$1 file=$2 nets=$3 top dir net
  top=$(basename "$file" .sv)
  dir=$tree/eqy
  mkdir -p "$dir"
  if cmp -s "$root/$file" "$tree/$file"; then
    echo "not proved, the mutated file equals the unchanged one"
    return
  fi
  case $file in
    rtl/ewh_regfile_1r1w.sv | rtl/ewh_sram_1rw.sv)
      echo "not proved, $file is a RAM wrapper that the proof replaces with a stub"
      return
      ;;
  esac
  sed -E "s|^([^-+#/ ].*)$|$root/\1|" "$root/rtl/ewh_l1d.f" > "$dir/gold.f"
  sed -E "s|^([^-+#/ ].*)$|$tree/\1|" "$tree/rtl/ewh_l1d.f" > "$dir/gate.f"
  mkdir -p "$dir/stub"
  stub_wrappers "$dir/gold.f" "$dir/stub"
  stub_wrappers "$dir/gate.f" "$dir/stub"
  cat > "$dir/row.eqy" <<EOT
[gold]
read_slang -DSYNTHESIS --empty-blackboxes -f $dir/gold.f --top $top
prep -top $top
async2sync

[gate]
read_slang -DSYNTHESIS --empty-blackboxes -f $dir/gate.f --top $top
prep -top $top
async2sync

[match $top]
EOT
  for net in ${nets//,/ }; do
    case $net in
      - | +*) ;;
      *) echo "gold-nomatch $net" >> "$dir/row.eqy" ;;
    esac
  done
  cat >> "$dir/row.eqy" <<EOT

[collect $top]
join *
EOT
  for net in ${nets//,/ }; do
    case $net in
      +*) echo "bind ${net#+}" >> "$dir/row.eqy" ;;
    esac
  done
  cat >> "$dir/row.eqy" <<EOT

[strategy pdr]
use sby
engine abc pdr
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

# The unchanged run of the row's test is judged when every run has ended. A row that eqy
# proves equivalent cannot be killed, so the proof goes before its test.
run_row() {
  local id=$1 file line class old new test first tree start outcome nets proof=
  IFS=$'\t' read -r _ file line class old new test first _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  tree=$build/$id
  start=$(date +%s)
  copy_tree "$tree"
  if ! apply_row "$tree/$file" "$line" "$old" "$new"; then
    outcome="line gone"
  else
    nets=$(awk -v id="$id" '$1 == id { print $2 }' "$here/equivalent.txt" 2> /dev/null)
    [ -n "$nets" ] && proof=$(prove_equivalent "$tree" "$file" "$nets")
    if [ "$proof" = "equivalent (eqy)" ]; then
      outcome=$proof
    else
      outcome=$(run_test "$tree" "$test" "$tree/test.log" "$first")
      case $outcome in
        fails) outcome="killed" ;;
        passes) outcome=${proof:-survived} ;;
      esac
    fi
  fi
  printf '%s\t%s\t%s\n' "$outcome" "$test" "$(($(date +%s) - start))" > "$build/$id.result"

  # a row's build takes a few hundred megabytes; its log stays
  rm -rf "$tree/build"
}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep -v '^#' "$table" | tail -n +2 | cut -f 1)
fi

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

# A waived row passes whatever its outcome, and a survivor runs the whole suite, so a full
# run leaves waived rows out. Naming a row on the command line runs it.
run_ids=()
declare -A not_run=()
for id in "${ids[@]}"; do
  if [ $# -eq 0 ] && [ -n "${waived[$id]:-}" ]; then
    not_run[$id]=1
  else
    run_ids+=("$id")
  fi
done

# each test once on an unchanged copy
run_baseline() {
  local test=$1 name
  name=$(echo "$test" | tr / _)
  copy_tree "$build/baseline/$name.tree"
  run_test "$build/baseline/$name.tree" "$test" "$build/baseline/$name.log" > "$build/baseline/$name"
  rm -rf "$build/baseline/$name.tree"
}

# One queue of unchanged runs and rows. The top-level testbench takes the longest to build
# and to run, so its runs go first, to avoid a long build at the tail.
run_job() {
  case $1 in
    baseline:*) run_baseline "${1#baseline:}" ;;
    *) run_row "$1" ;;
  esac
}

# The unchanged top-level result from LOG: the tests that the rows run must all pass, and
# every test of the list must have its result, at its seed, to show that the run was whole.
take_unchanged() {
  local log=$1 list=$root/dv/tests/tests.list known=$root/dv/tests/known_failures.txt
  if [ ! -f "$log" ] || [ ! -f "$log.tree" ]; then
    echo "unchanged top-level run: $log or its .tree file is missing, the suite runs here"
    return 1
  fi
  if [ "$(cat "$log.tree")" != "$(fingerprint "$list")" ]; then
    echo "unchanged top-level run: $log is of another tree or test list, the suite runs here"
    return 1
  fi
  grep -v -F -w -f <(awk '{print $1}' "$known") "$list" > "$build/baseline/dv.list"
  if ! awk -v seconds="$build/baseline/dv.seconds.new" '
    FILENAME == ARGV[1] { if (NF && $1 !~ /^#/) { seed[$1] = $2; order[++count] = $1 }; next }
    FILENAME == ARGV[2] { if (NF && $1 !~ /^#/) row_test[$1] = 1; next }
    $1 ~ /^(PASS|FAIL|KNOWN)$/ && ($2 in seed) && $3 == "(seed" && $4 == seed[$2] "," {
      result[$2] = $1
      time = $5
      sub(/s\).*/, "", time)
      took[$2] = time
    }
    END {
      for (i = 1; i <= count; i++)
        if (!(order[i] in result)) exit 3
      verdict = "passes"
      for (i = 1; i <= count; i++) {
        print order[i], took[order[i]] > seconds
        if ((order[i] in row_test) && result[order[i]] != "PASS") verdict = "fails"
      }
      print verdict
    }' "$list" "$build/baseline/dv.list" "$log" > "$build/baseline/dv.new"; then
    echo "unchanged top-level run: $log lacks the result of a test, the suite runs here"
    rm -f "$build/baseline/dv.new" "$build/baseline/dv.seconds.new"
    return 1
  fi
  mv "$build/baseline/dv.seconds.new" "$build/baseline/dv.seconds"
  mv "$build/baseline/dv.new" "$build/baseline/dv"
  echo "unchanged top-level run: taken from $log ($(cat "$build/baseline/dv"))"
}

rm -rf "$build"/*.result "$build/baseline"
mkdir -p "$build/baseline"
tests=$(for id in "${run_ids[@]}"; do
  awk -F '\t' -v id="$id" '$1 == id { print $7 }' "$table"
done | sort -u)
unchanged_taken=0
pending=0
if [ -n "$unchanged_log" ] && grep -q -x dv <<< "$tests"; then
  if [ -e "$unchanged_log.pending" ]; then
    pending=1
  elif take_unchanged "$unchanged_log"; then
    unchanged_taken=1
  fi
fi

# unchanged unit results: exit status 0 passes, any other fails
units_taken=0
if [ -n "$unit_results" ]; then
  if [ -f "$unit_results/units.tree" ] &&
    [ "$(cat "$unit_results/units.tree")" = "$(fingerprint "$root/dv/tests/tests.list")" ]; then
    units_taken=1
  else
    echo "unchanged unit runs: $unit_results is of another tree or lacks units.tree, they run here"
  fi
fi
for test in $tests; do
  status_file=$unit_results/$(basename "$test").status
  if [ "$test" != dv ] && [ $units_taken -eq 1 ] && [ -f "$status_file" ]; then
    if [ "$(cat "$status_file")" = 0 ]; then
      echo passes > "$build/baseline/$(echo "$test" | tr / _)"
    else
      echo fails > "$build/baseline/$(echo "$test" | tr / _)"
    fi
    echo "unchanged run of $test: taken from $status_file ($(cat "$build/baseline/$(echo "$test" | tr / _)"))"
  fi
done

# Rows that waived.txt or equivalent.txt name are expected to survive, or to go through eqy
# first, so they start first among the rows of their testbench.
expected=$(cat "$here/waived.txt" "$here/equivalent.txt" 2> /dev/null | awk '$1 !~ /^#/ { print $1 }')
expected_first() {
  while read -r id; do
    if grep -q -x "$id" <<< "$expected"; then echo "0 $id"; else echo "1 $id"; fi
  done | sort -s -n -k 1,1 | cut -d ' ' -f 2
}
top_queue() {
  if [ $pending -eq 1 ]; then
    echo "unchanged:dv"
  else
    for test in $tests; do
      [ "$test" = dv ] && [ $unchanged_taken -eq 0 ] && echo "baseline:$test"
    done
  fi
  for id in "${run_ids[@]}"; do
    awk -F '\t' -v id="$id" '$1 == id && $7 == "dv" { print $1 }' "$table"
  done | expected_first
}
unit_queue() {
  for test in $tests; do
    [ "$test" = dv ] || [ -f "$build/baseline/$(echo "$test" | tr / _)" ] || echo "baseline:$test"
  done
  for id in "${run_ids[@]}"; do
    awk -F '\t' -v id="$id" '$1 == id && $7 != "dv" { print $1 }' "$table"
  done | expected_first
}
if [ $pending -eq 1 ]; then
  mapfile -t queue < <(unit_queue; top_queue)
else
  mapfile -t queue < <(top_queue; unit_queue)
fi

# Queued runs start in order while their processes fit in JOBS. A top-level run takes half
# of them, because a row that survives runs the whole suite; a unit run takes two.
top_jobs=$((jobs / 2))
[ $top_jobs -ge $row_jobs ] || top_jobs=$row_jobs
declare -A running=()
used=0
next=0
while [ $next -lt ${#queue[@]} ] || [ ${#running[@]} -gt 0 ]; do
  while [ $next -lt ${#queue[@]} ]; do
    # the unchanged top-level run, once the suite has ended
    if [ "${queue[$next]}" = unchanged:dv ]; then
      while [ -e "$unchanged_log.pending" ]; do
        sleep 10
      done
      if take_unchanged "$unchanged_log"; then
        next=$((next + 1))
        continue
      fi
      queue[$next]=baseline:dv
    fi
    case ${queue[$next]} in
      baseline:dv) weight=$top_jobs ;;
      baseline:*) weight=$row_jobs ;;
      *)
        weight=$row_jobs
        awk -F '\t' -v id="${queue[$next]}" '$1 == id && $7 == "dv" { found = 1 } END { exit !found }' \
          "$table" && weight=$top_jobs
        ;;
    esac
    [ ${#running[@]} -eq 0 ] || [ $((used + weight)) -le "$jobs" ] || break
    (
      row_jobs=$weight
      run_job "${queue[$next]}"
    ) &
    running[$!]=$weight
    used=$((used + weight))
    next=$((next + 1))
  done
  wait -n
  for pid in "${!running[@]}"; do
    kill -0 "$pid" 2> /dev/null && continue
    wait "$pid"
    used=$((used - running[$pid]))
    unset "running[$pid]"
  done
done

# a row whose test fails unchanged has no verdict of its own
for id in "${ids[@]}"; do
  test=$(awk -F '\t' -v id="$id" '$1 == id { print $7 }' "$table")
  if [ -n "${not_run[$id]:-}" ]; then
    printf 'not run\t%s\t0\n' "$test" > "$build/$id.result"
    continue
  fi
  [ -f "$build/$id.result" ] || printf 'no result\t%s\t0\n' "$test" > "$build/$id.result"
  IFS=$'\t' read -r outcome _ seconds < "$build/$id.result"
  if [ "$outcome" != "line gone" ] &&
    [ "$(cat "$build/baseline/$(echo "$test" | tr / _)" 2> /dev/null)" != "passes" ]; then
    printf 'test fails unchanged\t%s\t%s\n' "$test" "$seconds" > "$build/$id.result"
  fi
done

passed=0
failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line class _ _ test _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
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
