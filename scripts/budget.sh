#!/usr/bin/env bash
# Unit port budgets from the synthesized tlr_top
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/budget}
flow_home=${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}
table=$root/syn/unit_budget.tcl
mkdir -p "$build"
export TMPDIR=/tmp

[ -f "$flow_home/Makefile" ] || { echo "budget: FAIL, no flow at $flow_home"; exit 1; }

# Synthesize the top with every module kept
echo "budget: synthesizing tlr_top with its hierarchy kept into $build"
make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" TLR_ROOT="$root" \
  WORK_HOME="$build" FLOW_HOME="$flow_home" NUM_CORES="${NUM_CORES:-2}" \
  SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth > "$build/synth.log" 2>&1 || {
  echo "budget: FAIL, synthesis stopped, see $build/synth.log"
  tail -20 "$build/synth.log"
  exit 1
}
netlist=$build/results/asap7/tlr_top/base/1_2_yosys.v
[ -s "$netlist" ] || { echo "budget: FAIL, no netlist at $netlist"; exit 1; }

# Time each unit's ports at the slow corner
lib_dir=$flow_home/platforms/asap7/lib/NLDM
libs="$(ls "$lib_dir"/*SS_nldm*.lib* | tr '\n' ' ')"
libs+="$lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_256x32.lib"
echo "budget: timing the unit ports of $netlist"
rm -f "$build/graph.txt"
if ! NETLIST="$netlist" LIBS="$libs" GRAPH="$build/graph.txt" \
  sta -no_init -exit "$root/scripts/budget_graph.tcl" > "$build/graph.log" 2>&1; then
  echo "budget: FAIL, timing run stopped, see $build/graph.log"
  tail -20 "$build/graph.log"
  exit 1
fi
grep '^budget_graph:' "$build/graph.log"
[ -s "$build/graph.txt" ] || { echo "budget: FAIL, no timing graph"; exit 1; }

# Solve the budgets and write the table, with the options of BUDGET_OPTIONS
read -r -a options <<< "${BUDGET_OPTIONS:-}"
echo "budget: solving with options: ${options[*]:-none}"
python3 "$root/scripts/budget.py" "${options[@]}" "$build/graph.txt" "$table"
