#!/usr/bin/env bash
# Coverage report of the last make test run

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

build_dir=${BUILD_DIR:-$root/build}
top_dir=$build_dir/tb/coverage
unit_dir=$build_dir/unit_rbuf/coverage
report=$build_dir/coverage_report.txt
known_list=dv/tests/known_issues.list
status=0

# Count the runs that must have left a coverage file
lists=$(ls dv/tests/*.list | grep -v known_issues.list)
expected=0
while read -r name seed _; do
  case "$name" in '' | \#*) continue ;; esac
  if [ -f "$top_dir/${name}_${seed}.dat" ]; then
    expected=$((expected + 1))
  elif awk -v n="$name" -v s="$seed" '$1 == n && ($2 == s || $2 == "*") { f = 1 } END { exit !f }' \
    "$known_list"; then
    echo "coverage: no data from $name seed $seed, a known issue that stops early"
  else
    echo "coverage: FAIL, no coverage data from $name seed $seed"
    status=1
  fi
done < <(cat $lists)
unit_files=$(ls "$unit_dir"/*.dat 2>/dev/null | wc -l)
echo "coverage: $expected top-level and $unit_files replay buffer bench data files"
if [ "$expected" -eq 0 ] || [ "$unit_files" -eq 0 ]; then
  echo "coverage: FAIL, run make test first"
  exit 1
fi

# Merge both benches and report
if ! verilator_coverage --write "$build_dir/coverage_merged.dat" "$top_dir"/*.dat "$unit_dir"/*.dat; then
  echo "coverage: FAIL, verilator_coverage could not merge"
  exit 1
fi
verilator_coverage --annotate "$build_dir/coverage_annotated" "$build_dir/coverage_merged.dat" \
  >/dev/null
python3 scripts/coverage_report.py "$build_dir/coverage_merged.dat" dv/coverage/exclusions.txt \
  dv/checkers doc/verification.rst >"$report" 2>&1
report_status=$?
cat "$report"
[ "$report_status" -eq 0 ] || status=1
echo "coverage: report in $report, annotated sources in $build_dir/coverage_annotated"

if [ $status -eq 0 ]; then echo "coverage: PASS"; else echo "coverage: FAIL"; fi
exit $status
