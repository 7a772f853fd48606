#!/usr/bin/env bash
# Build the top-level testbench and run the test list

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

build_dir=${BUILD_DIR:-build/tb}
file_list=${TB_FILELIST:-dv/tb/tb.f}
test_timeout=${TEST_TIMEOUT:-300}
test_lists=${TEST_LISTS:-$(ls dv/tests/*.list | grep -v known_issues.list)}
known_list=dv/tests/known_issues.list
log_dir=$build_dir/logs

mkdir -p "$log_dir"

# Build once
# Every test task is inlined into one initial process, so split the generated
# functions to keep the C++ compile to minutes.
# TB_PREBUILT=1 reuses the binary already in the build folder, so that
# several runners can share one build
if [ "${TB_PREBUILT:-0}" = 1 ]; then
  if [ ! -x "$build_dir/obj/tlr_tb" ]; then
    echo "No testbench built in $build_dir"
    echo "0 passed, 1 failed"
    exit 1
  fi
  echo "Using the testbench built in $build_dir"
else
  echo "Building testbench in $build_dir"
  # TB_VERILATOR_FLAGS adds options (coverage), TB_MAKEFLAGS sets the C++
  # optimisation (OPT_FAST=-O0 for mutant builds)
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal --x-initial unique -O2 \
      --output-split-cfuncs 2000 --top-module tlr_tb -f "$file_list" -LDFLAGS -lz \
      ${TB_VERILATOR_FLAGS:-} ${TB_MAKEFLAGS:+-MAKEFLAGS "$TB_MAKEFLAGS"} \
      --Mdir "$build_dir/obj" -o tlr_tb -j "${BUILD_JOBS:-2}" >"$log_dir/build.log" 2>&1; then
    tail -n 30 "$log_dir/build.log"
    echo "Build failed, see $log_dir/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi
binary=$build_dir/obj/tlr_tb

# Known issues match on the test name and, if given, the seed
is_known() {
  local name=$1 seed=$2
  [ -f "$known_list" ] || return 1
  awk -v n="$name" -v s="$seed" \
    '$1 !~ /^#/ && $1 == n && ($2 == s || $2 == "*") { found = 1 } END { exit !found }' \
    "$known_list"
}

metric() {
  local value
  value=$(awk -v m="$2" '$1 == "METRIC" && $2 == m { v = $3 } END { print v }' "$1")
  echo "${value:--}"
}

passed=0
failed=0
unexpected=0
table=()

while read -r name seed args; do
  case "$name" in '' | \#*) continue ;; esac
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
    continue
  fi

  # Run one test
  log=$log_dir/${name}_${seed}.log
  echo "Running $name seed $seed $args"
  start=$(date +%s)
  # shellcheck disable=SC2086
  coverage_file=()
  [ -n "${COVERAGE_DIR:-}" ] && coverage_file=(+verilator+coverage+file+"$COVERAGE_DIR/${name}_${seed}.dat")
  timeout "$test_timeout" "$binary" +TEST="$name" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${coverage_file[@]}" $args >"$log" 2>&1 </dev/null
  status=$?
  seconds=$(($(date +%s) - start))

  # Judge by the verdict line
  if grep -q "^TEST PASSED $name\$" "$log" && [ $status -eq 0 ]; then
    result=passed
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    reason=$(grep -m1 "^TEST FAILED" "$log" | sed "s/^TEST FAILED $name: //")
    [ $status -eq 124 ] && reason="wall clock timeout after ${test_timeout} s"
    [ -z "$reason" ] && reason="no verdict (exit status $status)"
    if is_known "$name" "$seed"; then
      result=known
      echo "  known issue: $reason"
    else
      result=FAILED
      unexpected=$((unexpected + 1))
      echo "  failed: $reason"
    fi
  fi
  echo "  $result in ${seconds} s"

  table+=("$(printf '%-18s %6s %-7s %6s %6s %8s %7s %9s %5s' "$name" "$seed" "$result" \
    "$(metric "$log" tx_latency_max)" "$(metric "$log" rx_latency_max)" \
    "$(metric "$log" retry_recovery_max)" "$(metric "$log" fill)" \
    "$(metric "$log" cycles)" "$seconds")")
done < <(cat $test_lists)

# Summarize
echo
printf '%-18s %6s %-7s %6s %6s %8s %7s %9s %5s\n' test seed result tx_lat rx_lat recovery fill \
  cycles secs
for row in "${table[@]}"; do echo "$row"; done
echo
echo "Targets: tx_lat <= 2, rx_lat <= 3, recovery <= 168, fill >= 99 error-free, >= 93 at 1e-3"
echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
