#!/usr/bin/env bash
# Gate-level checks of the synthesized tlr_top

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

build=${BUILD_DIR:-$root/build/gls}
synth_build=${SYNTH_BUILD_DIR:-$root/build/synth}
flow_home=${FLOW_HOME:-}
run_timeout=${GLS_TIMEOUT:-3600}
test_list=${GLS_TESTS:-dv/gls/tests.list}
steps=${*:-xcheck test}
failures=0
summary=()

mkdir -p "$build"
export TMPDIR=/tmp

verdict() {
  local result=$1
  shift
  echo "gls: $result $*"
  summary+=("$result $*")
  [ "$result" = PASS ] || failures=$((failures + 1))
}

finish() {
  echo
  for line in "${summary[@]}"; do echo "gls: $line"; done
  if [ $failures -eq 0 ]; then
    echo "gls: PASS"
    exit 0
  fi
  echo "gls: FAIL, $failures failed checks"
  exit 1
}

# Find the tools and the cell models
for tool in iverilog vvp verilator yosys; do
  command -v $tool >/dev/null || verdict FAIL "setup: $tool not found"
done
cells_dir=$flow_home/platforms/asap7/verilog/stdcell
if [ -z "$flow_home" ] || ! ls "$cells_dir"/*RVT*.v >/dev/null 2>&1; then
  verdict FAIL "setup: no ASAP7 cell models, FLOW_HOME must point to the flow folder"
fi
[ $failures -eq 0 ] || finish
cell_models=("$cells_dir"/*RVT*.v "$cells_dir/empty.v")
macro_models=(dv/models/fakeram7_256x256.v dv/models/fakeram7_256x32.v)
lib_dir=$flow_home/platforms/asap7/lib/NLDM
cell_libs=("$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_*.lib*)
macro_libs=("$lib_dir/fakeram7_256x256.lib" "$lib_dir/fakeram7_256x32.lib")

# Find the netlist, and synthesize if it is missing or older than the sources
find_netlist() {
  netlist=$(ls "$synth_build"/results/asap7/tlr_top/*/1_synth.v 2>/dev/null | head -1)
  [ -n "$netlist" ] || netlist=$(ls "$synth_build"/results/asap7/tlr_top/*/1_2_yosys.v 2>/dev/null | head -1)
}
find_netlist
if [ -z "$netlist" ]; then
  echo "gls: no netlist in $synth_build, running synthesis"
elif [ -n "$(find rtl syn -newer "$netlist" -type f | head -1)" ]; then
  echo "gls: netlist $netlist is older than rtl/ or syn/, running synthesis"
  netlist=
fi
if [ -z "$netlist" ]; then
  BUILD_DIR="$synth_build" bash scripts/synth.sh || verdict FAIL "synthesis failed"
  find_netlist
  [ -n "$netlist" ] || verdict FAIL "no netlist after synthesis"
  [ $failures -eq 0 ] || finish
fi
cells=$(grep -c '_ASAP7_75t_R ' "$netlist")
macros=$(grep -c '^ *fakeram7_' "$netlist")
echo "gls: netlist $netlist, $cells cells and $macros macros"
if [ "$macros" -ne 4 ]; then
  verdict FAIL "netlist has $macros SRAM macros, 4 expected"
  finish
fi

# Start from unknown state in Icarus
run_xcheck() {
  local log=$build/xcheck.log start seconds status checked
  echo "gls: compiling the X check for Icarus"
  start=$(date +%s)
  if ! iverilog -g2005 -o "$build/xcheck.vvp" -s tlr_gls_xcheck dv/gls/tlr_gls_xcheck.v \
      "$netlist" "${macro_models[@]}" "${cell_models[@]}" >"$build/xcheck_build.log" 2>&1; then
    tail -n 20 "$build/xcheck_build.log"
    verdict FAIL "xcheck: Icarus compile failed, see $build/xcheck_build.log"
    return
  fi

  echo "gls: running the X check"
  timeout "$run_timeout" vvp -n "$build/xcheck.vvp" >"$log" 2>&1 </dev/null
  status=$?
  seconds=$(($(date +%s) - start))
  grep '^xcheck: \(PASS\|FAIL\|end . [a-z_]* is\)' "$log" | sed 's/^/  /'
  checked=$(awk '/cycles checked after reset/ {print $2}' "$log")

  # Judge by the result and verdict lines
  if [ $status -eq 124 ]; then
    verdict FAIL "xcheck: wall clock timeout after $run_timeout s"
  elif [ $status -ne 0 ] || ! grep -q '^xcheck: result PASS$' "$log" || grep -q '^xcheck: FAIL' "$log"; then
    verdict FAIL "xcheck: see $log (exit status $status)"
  else
    verdict PASS "xcheck: control outputs known for ${checked:-?} cycles after reset, ${seconds} s"
  fi
}

# Run the listed top-level tests on two netlist instances in Verilator
run_tests() {
  local name seed args tb_copy flat obj=$build/tb/obj start build_seconds runs=0
  mkdir -p "$build/tb"
  if [ ! -f "$test_list" ]; then
    verdict FAIL "test: no test list $test_list"
    return
  fi

  # Point flip_stored_bit at the flattened macro names
  # Synthesis flattens tlr_top, so each SRAM macro keeps its RTL path only as
  # one escaped instance name. The product and the testbench source stay as they are.
  tb_copy=$build/tb/tlr_tb.sv
  sed 's/\(u_[ab]\)\.u_rbuf\.u_sram\.\(u_[a-z]*_[a-z]*\)\.flip_bit/\1.\\u_rbuf.u_sram.\2 .flip_bit/' \
    dv/tb/tlr_tb.sv >"$tb_copy"
  if [ "$(grep -c '\\u_rbuf\.u_sram\.' "$tb_copy")" -ne 8 ]; then
    verdict FAIL "test: flip_stored_bit paths not found in the testbench"
    return
  fi

  # Model the cells from their Liberty functions
  # With the ASAP7 cell models in Verilator the testbench never brought the link
  # up, while the same netlist passes in Icarus, so the cells are rebuilt from
  # their Liberty functions as plain gates and flip-flops. This also runs about
  # twenty times faster.
  echo "gls: flattening the netlist with cell functions from Liberty"
  start=$(date +%s)
  flat=$build/tb/tlr_top_flat.v
  if ! yosys -q -l "$build/tb/flatten.log" -p "read_liberty -ignore_miss_func ${cell_libs[*]};
      read_liberty -lib ${macro_libs[*]}; read_verilog $netlist; hierarchy -top tlr_top;
      flatten; opt_clean; write_verilog -noattr $flat" >/dev/null 2>&1; then
    tail -n 20 "$build/tb/flatten.log"
    verdict FAIL "test: flattening failed, see $build/tb/flatten.log"
    return
  fi
  if [ "$(grep -c '^ *fakeram7_' "$flat")" -ne 4 ]; then
    verdict FAIL "test: flattened netlist lost its SRAM macros"
    return
  fi

  echo "gls: building the gate-level testbench in $build/tb"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Wno-TIMESCALEMOD --x-initial unique --x-assign unique -O2 --output-split-cfuncs 2000 \
      +define+TLR_NETLIST \
      --top-module tlr_tb -f dv/gls/tb_gls.f "$tb_copy" "$flat" \
      -LDFLAGS -lz --Mdir "$obj" -o tlr_tb -j "${BUILD_JOBS:-2}" >"$build/tb/build.log" 2>&1; then
    tail -n 20 "$build/tb/build.log"
    verdict FAIL "test: Verilator build failed, see $build/tb/build.log"
    return
  fi
  build_seconds=$(($(date +%s) - start))
  echo "gls: flattened and built in $build_seconds s"

  while read -r name seed args; do
    case "$name" in '' | \#*) continue ;; esac
    run_one
    runs=$((runs + 1))
  done <"$test_list"
  [ $runs -gt 0 ] || verdict FAIL "test: $test_list lists no test"
}

run_one() {
  local log=$build/tb/${name}_${seed}.log start seconds status cycles
  echo "gls: running $name seed $seed $args"
  start=$(date +%s)
  # Cut the watchdog to 100,000 cycles, five times the longest listed test, so
  # that a hang on the netlist fails in a minute instead of a quarter of an hour.
  # shellcheck disable=SC2086
  timeout "$run_timeout" "$obj/tlr_tb" +TEST="$name" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +WATCHDOG=100000 $args >"$log" 2>&1 </dev/null
  status=$?
  seconds=$(($(date +%s) - start))
  cycles=$(awk '$1 == "METRIC" && $2 == "cycles" {print $3}' "$log")

  # Judge by the verdict line
  if [ $status -eq 124 ]; then
    verdict FAIL "test: $name seed $seed, wall clock timeout after $run_timeout s"
  elif [ $status -eq 0 ] && grep -q "^TEST PASSED $name\$" "$log"; then
    verdict PASS "test: $name seed $seed, ${cycles:-?} cycles, run ${seconds} s"
  else
    grep -m1 '^TEST FAILED' "$log" | sed 's/^/  /'
    verdict FAIL "test: $name seed $seed, see $log (exit status $status)"
  fi
}

for step in $steps; do
  case $step in
    xcheck) run_xcheck ;;
    test) run_tests ;;
    *) verdict FAIL "unknown step $step" ;;
  esac
done
finish
