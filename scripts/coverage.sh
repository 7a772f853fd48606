#!/usr/bin/env bash
# Coverage run of every test

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

build_dir=${BUILD_DIR:-$root/build/coverage}
jobs=${TEST_JOBS:-4}
flags="--coverage-line --coverage-user"
data_dir=$build_dir/data
result_dir=$build_dir/results
report=$build_dir/coverage_report.txt
status=0
start=$(date +%s)

rm -rf "$data_dir" "$result_dir"
mkdir -p "$data_dir" "$result_dir"

elapsed() {
  echo "$(($(date +%s) - start)) s"
}

# Check the register header
echo "coverage: register header check"
if ! python3 dv/tests/check_regs_header.py; then
  echo "coverage: FAIL, register header check"
  status=1
fi

# Run the replay buffer bench in the background while the top level builds
echo "coverage: replay buffer bench, started in the background"
BUILD_DIR=$build_dir/unit_rbuf UNIT_VERILATOR_FLAGS="$flags" COVERAGE_DIR=$data_dir \
  bash dv/unit/rbuf/run.sh >"$build_dir/unit_rbuf.log" 2>&1 &
unit_pid=$!

# Build the top level once, by giving the runner a name that matches no test
echo "coverage: building the top-level testbench with $flags"
if ! BUILD_DIR=$build_dir/tb TB_VERILATOR_FLAGS="$flags" bash scripts/run_tests.sh \
  no_test >"$build_dir/build.out" 2>&1; then
  cat "$build_dir/build.out"
  echo "coverage: FAIL, top-level build"
  wait "$unit_pid"
  exit 1
fi
echo "coverage: built in $(elapsed)"

# Run each test and seed in its own runner, on the shared binary
lists=$(ls dv/tests/*.list | grep -v known_issues.list)
cat $lists | awk '$1 !~ /^#/ && NF > 0' >"$result_dir/all.list"
runs=$(wc -l <"$result_dir/all.list")
echo "coverage: running $runs tests, $jobs at a time"
for index in $(seq 1 "$runs"); do
  sed -n "${index}p" "$result_dir/all.list" >"$result_dir/run$index.list"
done

# Each runner takes one test, so it must not fan out itself
export BUILD_DIR=$build_dir/tb TB_PREBUILT=1 COVERAGE_DIR=$data_dir TEST_JOBS=1 result_dir
seq 1 "$runs" | xargs -P "$jobs" -I{} bash -c '
  TEST_LISTS=$result_dir/run$1.list bash scripts/run_tests.sh >"$result_dir/run$1.out" 2>&1
  echo $? >"$result_dir/run$1.rc"
  echo "  $(cat "$result_dir/run$1.list"): $(tail -n 1 "$result_dir/run$1.out")"' _ {}
unset TB_PREBUILT COVERAGE_DIR TEST_JOBS
echo "coverage: tests finished at $(elapsed)"

# Add up the runners
passed=0
failed=0
rows=()
for index in $(seq 1 "$runs"); do
  out=$result_dir/run$index.out
  summary=$(tail -n 1 "$out" 2>/dev/null)
  if ! [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    echo "coverage: FAIL, no summary from the runner of $(cat "$result_dir/run$index.list")"
    status=1
    continue
  fi
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
  [ "$(cat "$result_dir/run$index.rc")" = 0 ] || status=1
  while read -r row; do rows+=("$row"); done < <(awk '/^test +seed/ { on = 1; next }
    on && NF == 0 { exit } on { print }' "$out")
done

echo
printf '%-18s %6s %-7s %6s %6s %8s %7s %9s %5s\n' test seed result tx_lat rx_lat recovery fill \
  cycles secs
for row in "${rows[@]}"; do echo "$row"; done
echo
echo "Targets: tx_lat <= 2, rx_lat <= 3, recovery <= 168, fill >= 99 error-free, >= 93 at 1e-3"
echo "$passed passed, $failed failed"
if [ $((passed + failed)) -ne "$runs" ]; then
  echo "coverage: FAIL, $runs tests listed but $((passed + failed)) run"
  status=1
fi

# Collect the replay buffer bench
wait "$unit_pid"
unit_status=$?
echo
cat "$build_dir/unit_rbuf.log"
[ "$unit_status" -eq 0 ] || status=1

# Merge and report
echo
top_files=$(ls "$data_dir" | grep -cv '^rbuf_')
unit_files=$(ls "$data_dir" | grep -c '^rbuf_')
unit_runs=$(grep -c '^running ' "$build_dir/unit_rbuf.log")
echo "coverage: merging $top_files top-level and $unit_files replay buffer bench files"
if [ "$top_files" -ne "$runs" ] || [ "$unit_files" -ne "$unit_runs" ] ||
  [ "$unit_runs" -eq 0 ]; then
  echo "coverage: FAIL, a run left no coverage file"
  status=1
fi
if ! verilator_coverage --write "$build_dir/merged.dat" "$data_dir"/*.dat; then
  echo "coverage: FAIL, verilator_coverage could not merge"
  exit 1
fi
verilator_coverage --annotate "$build_dir/annotated" "$build_dir/merged.dat" >/dev/null
python3 scripts/coverage_report.py "$build_dir/merged.dat" dv/coverage/exclusions.txt \
  dv/checkers >"$report" 2>&1
report_status=$?
cat "$report"
[ "$report_status" -eq 0 ] || status=1
echo "coverage: report in $report, annotated sources in $build_dir/annotated"
echo "coverage: wall time $(elapsed)"

if [ $status -eq 0 ]; then echo "coverage: PASS"; else echo "coverage: FAIL"; fi
exit $status
