#!/usr/bin/env bash
# Apply each drawn mutant to a copy of the RTL and run the test that should catch it
#
# A mutant is killed when its test reports a failure from a check, an assertion
# or the cycle watchdog. A build error is reported as not built, and a wall-clock
# time-out is never counted as a kill. Rows of dv/mutants/equivalent.tsv are
# reported as proved equivalent, and rows of dv/mutants/waivers.tsv as waived.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/mutants}
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proofs=$root/dv/mutants/equivalent.tsv
units=${MUTANT_UNITS:-all}
ids=${MUTANT_IDS:-all}
jobs=${MUTANT_JOBS:-4}
time_limit=${MUTANT_TIME_LIMIT:-900}
mkdir -p "$build"

# Share compiled objects between mutants, which differ in a few generated files
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
fi

[ -f "$table" ] || { echo "mutants: FAIL, no table at $table"; exit 1; }

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$build/$id
  rm -rf "$work"
  mkdir -p "$work/src"
  (cd "$root" && tar cf - rtl dv scripts Makefile) | tar xf - -C "$work/src"

  # Apply the fault to the copy only
  local target=$work/src/$file
  # Follow a line that moved: take the match nearest to the drawn number
  local found
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^[[:space:]]+/, "", text) }
    text == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = NR } }
    END { if (at) print at }' "$target")
  if [ -z "$found" ]; then
    echo "$id LINE_GONE $file:$line"
    return
  fi
  line=$found
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$target"

  # Run the named test on the mutant
  local log=$work/test.log
  (cd "$work/src" && BUILD_DIR="$work/tb" timeout "$time_limit" \
    bash scripts/run_tests.sh $test > "$log" 2>&1)
  local status=$?
  if grep -q "^Build failed" "$log"; then
    echo "$id NOT_BUILT $file:$line"
  elif [ "$status" -eq 124 ]; then
    echo "$id SURVIVED_TIMEOUT $file:$line ($test)"
  elif grep -qE "TEST FAILED|WATCHDOG|Assertion failed" "$log" "$work"/tb/logs/*_*.log; then
    echo "$id KILLED $file:$line ($test)"
  else
    echo "$id SURVIVED $file:$line ($test)"
  fi
}
export -f run_one
export build root time_limit

echo "mutants: running $(grep -vc '^#' "$table") rows with $jobs jobs (units: $units)"
grep -v '^#' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  unit=$(basename "$file" .v | sed 's/^tlr_//; s/_.*//')
  if [ "$units" != all ] && ! grep -qw "$unit" <<< "$units"; then
    continue
  fi
  if [ "$ids" != all ] && ! grep -qw "$id" <<< "$ids"; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$build/results.txt"

killed=$(grep -c " KILLED " "$build/results.txt" || true)
survived=0
while read -r id verdict rest; do
  case "$verdict" in
    SURVIVED*)
      if [ -f "$proofs" ] && grep -q "^$id[[:space:]]" "$proofs"; then
        echo "mutants: $id survived and is proved equivalent: $(grep "^$id[[:space:]]" "$proofs" | cut -f2)"
      elif [ -f "$waivers" ] && grep -q "^$id[[:space:]]" "$waivers"; then
        echo "mutants: $id survived and is waived: $(grep "^$id[[:space:]]" "$waivers" | cut -f2)"
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
done < "$build/results.txt"
not_built=$(grep -c " NOT_BUILT " "$build/results.txt" || true)
gone=$(grep -c " LINE_GONE " "$build/results.txt" || true)
echo "mutants: $killed killed, $survived survived (unwaived), $not_built not built, $gone line gone"
[ "$survived" -eq 0 ] && [ "$not_built" -eq 0 ] && [ "$gone" -eq 0 ]
