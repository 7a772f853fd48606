#!/usr/bin/env bash
# Build the top-level testbench and run the test list

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

build_dir=${BUILD_DIR:-build/tb}
file_list=${TB_FILELIST:-dv/tb/tb.f}
test_timeout=${TEST_TIMEOUT:-1200}
jobs=${TEST_JOBS:-$(nproc)}
known_list=dv/tests/known_issues.list
log_dir=$build_dir/logs
result_dir=$build_dir/results
history=$build_dir/durations.txt
start_all=$(date +%s)

test_lists=${TEST_LISTS:-$(ls dv/tests/*.list | grep -v known_issues.list)}

mkdir -p "$log_dir" "$result_dir"
rm -f "$history.new"

# Build once
# Every test task is inlined into one initial process, so split the generated
# functions to keep the C++ compile to minutes.
# TB_VERILATOR_FLAGS adds options (coverage), TB_MAKEFLAGS adds make variables,
# TB_PLUSARGS adds plusargs to every test (a shorter watchdog for mutant runs)
binary=$build_dir/obj/tlr_tb
build_seconds=0
if [ "${TB_REUSE_BUILD:-0}" = 1 ] && [ -x "$binary" ]; then
  echo "Reusing the testbench in $build_dir/obj"
else
  echo "Building testbench in $build_dir"

  # Keep one object per generated file, so that a build in which one generated
  # file changed (a mutant) takes the others from the object cache. GCC writes
  # the precompiled header differently in every build, but the cache hands the
  # same header back when its source is unchanged, so the files compiled
  # against it still hit.
  if command -v ccache >/dev/null && [ -n "${CCACHE_DIR:-}" ]; then
    export OBJCACHE=ccache
    export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$(cd "$build_dir/.." && pwd)}
    export CCACHE_NOHASHDIR=1
    export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  fi
  # Leave out Verilator's assignment lifetime passes. They take about a third
  # of its own time on this testbench, which every mutant pays again, and
  # make no measurable difference to the simulation speed.
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal --x-initial unique -O2 \
      -fno-life -fno-life-post \
      --output-split-cfuncs 2000 --output-groups 0 --top-module tlr_tb -f "$file_list" \
      -LDFLAGS -lz ${TB_VERILATOR_FLAGS:-} \
      ${TB_MAKEFLAGS:+-MAKEFLAGS "$TB_MAKEFLAGS"} \
      --Mdir "$build_dir/obj" -o tlr_tb -j "${BUILD_JOBS:-2}" >"$log_dir/build.log" 2>&1; then
    tail -n 30 "$log_dir/build.log"
    echo "Build failed, see $log_dir/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
  build_seconds=$(($(date +%s) - start_all))
  echo "Built in ${build_seconds} s"
fi
if [ "${TB_BUILD_ONLY:-0}" = 1 ]; then
  exit 0
fi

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

# Run one test and leave its verdict in the results folder
run_one() {
  local name=$1 seed=$2 args=$3
  local log=$log_dir/${name}_${seed}.log
  local result_file=$result_dir/${name}_${seed}
  local start status seconds result reason
  local coverage_file=()
  [ -n "${COVERAGE_DIR:-}" ] &&
    coverage_file=(+verilator+coverage+file+"$COVERAGE_DIR/${name}_${seed}.dat")
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$test_timeout" "$binary" +TEST="$name" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${coverage_file[@]}" $args ${TB_PLUSARGS:-} >"$log" 2>&1 </dev/null
  status=$?
  seconds=$(($(date +%s) - start))

  # Judge by the verdict line
  reason=""
  if grep -q "^TEST PASSED $name\$" "$log" && [ $status -eq 0 ]; then
    result=passed
  else
    reason=$(grep -m1 "^TEST FAILED" "$log" | sed "s/^TEST FAILED $name: //")
    [ $status -eq 124 ] && reason="wall clock timeout after ${test_timeout} s"
    [ -z "$reason" ] && reason="no verdict (exit status $status)"
    if is_known "$name" "$seed"; then
      result=known
    else
      result=FAILED
    fi
  fi
  printf '%s %s %s\n' "$result" "$seconds" "$reason" >"$result_file"
  if [ "${TEST_STOP_AT_FAILURE:-0}" = 1 ] && grep -qE "^TEST FAILED|Assertion failed" "$log"; then
    touch "$result_dir/stop"
  fi
  if [ -n "$reason" ]; then
    echo "Finished $name seed $seed: $result in ${seconds} s ($reason)"
  else
    echo "Finished $name seed $seed: $result in ${seconds} s"
  fi
}

# Collect the selected entries in list order
names=()
seeds=()
arguments=()
soak=()
for list in $test_lists; do
  while read -r name seed args; do
    case "$name" in '' | \#*) continue ;; esac
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
      continue
    fi
    names+=("$name")
    seeds+=("$seed")
    arguments+=("$args")
    case "$list" in *tests_soak.list) soak+=(1) ;; *) soak+=(0) ;; esac
  done <"$list"
done

# Start the longest first, by the seconds each took last time
# A soak entry never timed before goes first, and any other after the timed ones.
order=$(for i in "${!names[@]}"; do
  secs=""
  [ -f "$history" ] &&
    secs=$(awk -v n="${names[$i]}" -v s="${seeds[$i]}" \
      '$1 == n && $2 == s { v = $3 } END { print v }' "$history")
  [ -z "$secs" ] && secs=$((soak[i] ? 100000 : 0))
  echo "$i $secs"
done | sort -s -k2,2nr | awk '{ print $1 }')

# Launch no more tests after a failed check or assertion when TEST_STOP_AT_FAILURE is 1
echo "Running ${#names[@]} tests with $jobs jobs"
rm -f "$result_dir/stop"
for i in $order; do
  rm -f "$result_dir/${names[$i]}_${seeds[$i]}"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  if [ -f "$result_dir/stop" ]; then
    printf 'skipped - stopped at an earlier failure\n' >"$result_dir/${names[$i]}_${seeds[$i]}"
    continue
  fi
  echo "Running ${names[$i]} seed ${seeds[$i]} ${arguments[$i]}"
  run_one "${names[$i]}" "${seeds[$i]}" "${arguments[$i]}" &
done
wait

# Summarize in list order
passed=0
failed=0
skipped=0
unexpected=0
width=4
for name in "${names[@]}"; do [ ${#name} -gt $width ] && width=${#name}; done
format="%-${width}s %6s %-7s %6s %6s %8s %7s %7s %7s %8s %8s %9s %5s\n"
echo
# shellcheck disable=SC2059
printf "$format" test seed result tx_lat rx_lat recovery samples fill_ab fill_ba slots_ab \
  slots_ba cycles secs
for i in "${!names[@]}"; do
  name=${names[$i]}
  seed=${seeds[$i]}
  log=$log_dir/${name}_${seed}.log
  result_file=$result_dir/${name}_${seed}
  if [ -f "$result_file" ]; then
    read -r result seconds reason <"$result_file"
  else
    result=FAILED
    seconds=-
    reason="no result"
  fi
  case "$result" in
    passed) passed=$((passed + 1)) ;;
    known) failed=$((failed + 1)) ;;
    skipped) skipped=$((skipped + 1)) ;;
    *)
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
      ;;
  esac
  [ "$seconds" != - ] && echo "$name $seed $seconds" >>"$history.new"
  # shellcheck disable=SC2059
  printf "$format" "$name" "$seed" "$result" \
    "$(metric "$log" tx_latency_max)" "$(metric "$log" rx_latency_max)" \
    "$(metric "$log" retry_recovery_max)" "$(metric "$log" recovery_samples)" \
    "$(metric "$log" fill_ab)" "$(metric "$log" fill_ba)" \
    "$(metric "$log" fill_slots_ab)" "$(metric "$log" fill_slots_ba)" \
    "$(metric "$log" cycles)" "$seconds"
done

# Keep the seconds of tests not run this time
if [ -f "$history.new" ]; then
  [ -f "$history" ] && awk 'NR == FNR { seen[$1 " " $2] = 1; next } !(($1 " " $2) in seen)' \
    "$history.new" "$history" >>"$history.new"
  mv "$history.new" "$history"
fi

echo
echo "Targets: tx_lat <= 2, rx_lat <= 3, recovery <= 168, fill >= 99 error-free, >= 93 at 1e-3"
echo "Wall time $(($(date +%s) - start_all)) s (build ${build_seconds} s) with $jobs jobs"
if [ $skipped -gt 0 ]; then
  echo "$passed passed, $failed failed, $skipped skipped"
else
  echo "$passed passed, $failed failed"
fi
[ $unexpected -eq 0 ]
