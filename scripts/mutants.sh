#!/usr/bin/env bash
# Mutant runs
#
# A mutant is killed when its test reports a failure from a check, an assertion
# or the cycle watchdog. A test written as formal:FILE:TASK runs that SymbiYosys
# task of dv/formal on the mutated copy instead, and kills the mutant only with
# a counterexample. A build error is reported as not built, and a time-out or a
# tool error is never counted as a kill. A survivor listed in
# dv/mutants/equivalent.tsv has its proof run again and counts as proved only
# when the proof passes. Rows of dv/mutants/waivers.tsv are reported as waived.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/mutants}
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proofs=$root/dv/mutants/equivalent.tsv
units=${MUTANT_UNITS:-all}
ids=${MUTANT_IDS:-all}
jobs=${MUTANT_JOBS:-$(nproc)}
time_limit=${MUTANT_TIME_LIMIT:-3600}
test_override=${MUTANT_TEST:-}
mkdir -p "$build"
build=$(cd "$build" && pwd)

[ -f "$table" ] || { echo "mutants: FAIL, no table at $table"; exit 1; }
command -v verilator > /dev/null || { echo "mutants: FAIL, verilator is not on PATH"; exit 1; }
command -v python3 > /dev/null || { echo "mutants: FAIL, python3 is not on PATH"; exit 1; }

# Resolve every row to one line before anything runs
lines=$(python3 "$root/scripts/mutant_lines.py") ||
  { echo "mutants: FAIL, the rows do not resolve to one line each"; exit 1; }

# Build with the flags of make test and its object cache, so that a mutant
# compiles only the generated files that its one changed line touches. That is
# one to three files for most rows, but a change that adds or removes a
# variable of the model (M32) changes the header that every file includes, so
# each row may start as many compile jobs as there are rows at a time.
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
export BUILD_JOBS=${MUTANT_BUILD_JOBS:-$jobs}
if command -v ccache > /dev/null; then
  ccache --zero-stats > /dev/null
else
  echo "mutants: ccache not found, every mutant compiles from scratch"
fi

# Stop a hung mutant by the cycle watchdog long before the wall-clock limits.
# The limit is about twice the longest test in the lists (63,000 cycles).
export TB_PLUSARGS=${TB_PLUSARGS:-+WATCHDOG=${MUTANT_WATCHDOG:-120000}}
export TEST_TIMEOUT=${TEST_TIMEOUT:-1800}

# Run the seeds of a row two at a time and launch no more after the first
# failure, which already kills the mutant
export TEST_JOBS=${MUTANT_TEST_JOBS:-2}
export TEST_STOP_AT_FAILURE=1

# Copy the sources into a work folder
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/src"
  (cd "$root" && tar cf - rtl dv scripts Makefile) | tar xf - -C "$1/src"
}

# Run a SymbiYosys task on the mutated copy
run_formal() {
  local id=$1 where=$2 test=$3 work=$4 start=$5
  local sby_file task sby_path status result took property step
  IFS=: read -r _ sby_file task <<< "$test"
  sby_path=$work/src/dv/formal/$sby_file
  if [ -z "$task" ] || [ ! -f "$sby_path" ] ||
    ! sed -n '/^\[tasks\]/,/^\[/p' "$sby_path" | grep -qx "$task"; then
    echo "$id NO_TEST $where ($test names no task of dv/formal)"
    return
  fi

  # Refuse a reach task, whose witness would kill every mutant
  if grep -Eq "^($task: )?expect fail" "$sby_path"; then
    echo "$id NO_TEST $where ($test is a reach task)"
    return
  fi
  for tool in sby yosys yosys-abc; do
    if ! command -v "$tool" > /dev/null; then
      echo "$id FORMAL_ERROR $where ($test, $tool is not on PATH)"
      return
    fi
  done

  (cd "$work/src/dv/formal" && TMPDIR=/tmp timeout "$time_limit" \
    sby -f -d "$work/formal" "$sby_file" "$task") > "$work/formal.log" 2>&1
  status=$?
  took="$((SECONDS - start)) s"
  result=$(awk 'NR == 1 { print $1 }' "$work/formal/status" 2> /dev/null)

  # Count only a failed assertion with its trace as a kill
  if [ "$result" = FAIL ] && grep -q "counterexample trace" "$work/formal/logfile.txt"; then
    property=$(grep -o "failed assertion [^ ]*" "$work/formal/logfile.txt" | head -n 1 | cut -d' ' -f3)
    step=$(grep -o "in step [0-9]*" "$work/formal/logfile.txt" | head -n 1 | cut -d' ' -f3)
    echo "$id KILLED $where ($test, ${property:-an assertion} fails at step ${step:-?}, $took)"
  elif [ "$result" = PASS ] && [ "$status" -eq 0 ]; then
    echo "$id SURVIVED $where ($test passes, $took)"
  elif [ "$status" -eq 124 ] || [ "$result" = TIMEOUT ]; then
    echo "$id FORMAL_TIMEOUT $where ($test, $took)"
  else
    echo "$id FORMAL_ERROR $where ($test ended ${result:-without a status}, exit $status, $took)"
  fi
}

# Run the proof listed for a row from the unmutated repository. It prints the
# verdict and its detail, which run_one puts in the row's line.
run_proof() {
  local id=$1 work=$2
  local command start status took
  command=$(grep -P "^$id\t" "$proofs" | cut -f2)
  start=$SECONDS
  if [[ ! "$command" =~ ^scripts/[A-Za-z0-9_]+\.sh( [A-Za-z0-9_]+)*$ ]] ||
    [ ! -f "$root/${command%% *}" ]; then
    echo "PROOF_UNDECIDED|proof command '$command' cannot run"
    return
  fi
  # shellcheck disable=SC2086
  (cd "$root" && BUILD_DIR="$work/proof" EQY_JOBS=1 timeout "$time_limit" bash $command) \
    > "$work/proof.log" 2>&1
  status=$?
  took="$((SECONDS - start)) s"
  case "$status" in
    0) echo "PROVED|$command passes in $took" ;;
    1) echo "PROOF_FAILED|$command finds a difference in $took" ;;
    124) echo "PROOF_UNDECIDED|$command timed out after $took" ;;
    *) echo "PROOF_UNDECIDED|$command ended undecided or in error in $took" ;;
  esac
}

run_one() {
  local id=$1 file=$2 drawn=$3 line=$4 old=$5 new=$6 test=$7
  local work=$build/$id
  local start=$SECONDS
  if [ "$line" = gone ]; then
    echo "$id LINE_GONE $file:$drawn"
    return
  fi
  copy_tree "$work"

  # Apply the fault to the copy only
  local target=$work/src/$file
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$target"

  # Start the proof of a row listed as equivalent beside its test. Its verdict
  # counts only if the test survives.
  local proof_pid=""
  if [ -f "$proofs" ] && grep -qP "^$id\t" "$proofs"; then
    run_proof "$id" "$work" > "$work/proof.verdict" &
    proof_pid=$!
  fi

  # Hand a formal task to its own runner
  local verdict
  if [[ "$test" == formal:* ]]; then
    verdict=$(run_formal "$id" "$file:$line" "$test" "$work" "$start")
  else
    verdict=$(run_test "$id" "$file:$line" "$test" "$work" "$start")
  fi

  # Take the proof's verdict for a survivor
  if [ -n "$proof_pid" ]; then
    wait "$proof_pid"
    if [[ "$verdict" == "$id SURVIVED "* ]]; then
      local detail=${verdict#* SURVIVED $file:$line (} kind text
      IFS='|' read -r kind text < "$work/proof.verdict"
      verdict="$id ${kind:-PROOF_UNDECIDED} $file:$line (${detail%)}, ${text:-the proof left no verdict})"
    fi
  fi

  # Drop the row's objects, which the cache holds, to keep a whole run's disk use small
  rm -f "$work"/tb/obj/*.o "$work"/tb/obj/*.gch "$work"/tb/obj/*.a
  echo "$verdict"
}

# Run the named simulation test on the mutated copy
run_test() {
  local id=$1 where=$2 test=$3 work=$4 start=$5
  local log=$work/test.log
  mkdir -p "$work/tb/coverage"
  (cd "$work/src" && BUILD_DIR="$work/tb" COVERAGE_DIR="$work/tb/coverage" timeout "$time_limit" \
    bash scripts/run_tests.sh $test > "$log" 2>&1)
  local status=$?
  local took="$((SECONDS - start)) s"
  if grep -q "^Build failed" "$log"; then
    echo "$id NOT_BUILT $where ($took)"
  elif grep -q "^0 passed, 0 failed" "$log" || grep -q "^TEST FAILED [^:]*: unknown test" "$work"/tb/logs/*_*.log; then
    echo "$id NO_TEST $where ($test is not in a test list or not dispatched)"
  elif [ "$status" -eq 124 ]; then
    echo "$id SURVIVED_TIMEOUT $where ($test, $took)"
  elif grep -qE "TEST FAILED|WATCHDOG|Assertion failed" "$log" "$work"/tb/logs/*_*.log; then
    echo "$id KILLED $where ($test, $took)"
  else
    echo "$id SURVIVED $where ($test, $took)"
  fi
}
export -f run_one run_test run_formal run_proof copy_tree
export build root time_limit proofs

# Select the rows
grep -v '^#' "$table" | while IFS=$'\t' read -r id file drawn class old new test _; do
  unit=$(basename "$file" .v | sed 's/^tlr_//; s/_.*//')
  if [ "$units" != all ] && ! grep -qw "$unit" <<< "$units"; then
    continue
  fi
  if [ "$ids" != all ] && ! grep -qw "$id" <<< "$ids"; then
    continue
  fi
  line=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' <<< "$lines")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$drawn" "$line" "$old" "$new" "${test_override:-$test}"
done > "$build/rows.tsv"

# Start the rows with a proof first, because their proofs take longest
if [ -f "$proofs" ]; then
  awk -F'\t' 'NR == FNR { if ($1 !~ /^#/) listed[$1] = 1; next } { print ($1 in listed ? 0 : 1) "\t" $0 }' \
    "$proofs" "$build/rows.tsv" | sort -s -t$'\t' -k1,1n | cut -f2- > "$build/rows.sorted"
  mv "$build/rows.sorted" "$build/rows.tsv"
fi

# Build the unmutated copy first so that the mutants start from a warm cache.
# Rows that all name formal tasks need no testbench.
start_all=$SECONDS
if cut -f7 "$build/rows.tsv" | grep -qv '^formal:'; then
  echo "mutants: building the unmutated testbench"
  copy_tree "$build/original"
  (cd "$build/original/src" && BUILD_DIR="$build/original/tb" BUILD_JOBS=$jobs TB_BUILD_ONLY=1 \
    bash scripts/run_tests.sh > "$build/original/build.log" 2>&1)
  if [ ! -x "$build/original/tb/obj/tlr_tb" ]; then
    tail -n 20 "$build/original/build.log"
    echo "mutants: FAIL, the unmutated testbench does not build"
    exit 1
  fi
  echo "mutants: unmutated build took $((SECONDS - start_all)) s"
fi

echo "mutants: running $(wc -l < "$build/rows.tsv") of $(grep -vc '^#' "$table") rows with $jobs jobs (units: $units)"
[ -z "$test_override" ] || echo "mutants: every selected row runs against $test_override instead of its own test"
tr '\t\n' '\0\0' < "$build/rows.tsv" | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ |
  tee "$build/results.txt"

# Count the verdicts
killed=0
survived=0
proved=0
unproved=0
undecided=0
waived=0
contradicted=0
while read -r id verdict rest; do
  listed_proof=$([ -f "$proofs" ] && grep -P "^$id\t" "$proofs" | cut -f2)
  listed_waiver=$([ -f "$waivers" ] && grep -P "^$id\t" "$waivers" | cut -f2)
  case "$verdict" in
    KILLED)
      killed=$((killed + 1))
      if [ -n "$listed_proof" ]; then
        echo "mutants: $id is listed as equivalent but its test failed"
        contradicted=$((contradicted + 1))
      fi
      ;;
    PROVED)
      proved=$((proved + 1))
      ;;
    PROOF_FAILED | PROOF_UNDECIDED)
      echo "mutants: $id survived and its proof did not pass: $rest"
      unproved=$((unproved + 1))
      ;;
    FORMAL_ERROR | FORMAL_TIMEOUT)
      undecided=$((undecided + 1))
      ;;
    SURVIVED*)
      if [ -n "$listed_waiver" ]; then
        echo "mutants: $id survived and is waived: $listed_waiver"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
done < "$build/results.txt"
not_built=$(grep -c " NOT_BUILT " "$build/results.txt" || true)
gone=$(grep -c " LINE_GONE " "$build/results.txt" || true)
no_test=$(grep -c " NO_TEST " "$build/results.txt" || true)

# Fail a row that left no verdict
missing=0
while IFS=$'\t' read -r id _; do
  if ! grep -q "^$id " "$build/results.txt"; then
    echo "mutants: $id left no verdict"
    missing=$((missing + 1))
  fi
done < "$build/rows.tsv"

# List the equivalence proofs with their results and times
if grep -qE " (PROVED|PROOF_FAILED|PROOF_UNDECIDED) " "$build/results.txt"; then
  echo "mutants: equivalence proofs"
  sort "$build/results.txt" | awk '$2 ~ /^(PROVED|PROOF_FAILED|PROOF_UNDECIDED)$/ {
    detail = $0; sub(/^[^(]*\(/, "", detail); sub(/\)$/, "", detail)
    n = split(detail, part, ", ")
    printf "  %-4s %-15s %s\n", $1, $2, part[n] }'
fi

if command -v ccache > /dev/null; then
  echo "mutants: ccache $(ccache --print-stats | awk -F'\t' '
    $1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hit += $2 }
    $1 == "cache_miss" { miss += $2 }
    END { total = hit + miss; printf "%d hits, %d misses, %.1f%% hit rate", hit, miss, total ? 100 * hit / total : 0 }')"
fi
echo "mutants: wall time $((SECONDS - start_all)) s"
echo "mutants: $killed killed, $proved proved equivalent, $unproved with a proof that did not pass, $waived waived, $survived survived, $undecided formal runs undecided, $not_built not built, $gone line gone, $no_test without a test, $missing without a verdict"
[ "$survived" -eq 0 ] && [ "$not_built" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$no_test" -eq 0 ] &&
  [ "$contradicted" -eq 0 ] && [ "$unproved" -eq 0 ] && [ "$undecided" -eq 0 ] && [ "$missing" -eq 0 ]
