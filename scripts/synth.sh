#!/usr/bin/env bash
# Synthesize tlr_top for ASAP7 and time it at the slow corner before placement
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/synth}
flow_home=${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}
mkdir -p "$build"
export TMPDIR=/tmp

[ -f "$flow_home/Makefile" ] || { echo "synth: FAIL, no flow at $flow_home"; exit 1; }

# Run the stock synthesis step
echo "synth: running the flow's synthesis into $build"
make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" TLR_ROOT="$root" \
  WORK_HOME="$build" FLOW_HOME="$flow_home" NUM_CORES="${NUM_CORES:-4}" synth \
  > "$build/flow_synth.log" 2>&1 || {
  echo "synth: FAIL, flow synthesis failed, see $build/flow_synth.log"
  tail -20 "$build/flow_synth.log"
  exit 1
}

netlist=$(ls "$build"/results/asap7/tlr_top/*/1_synth.v 2>/dev/null | head -1 || true)
[ -n "$netlist" ] || netlist=$(ls "$build"/results/asap7/tlr_top/*/1_2_yosys.v 2>/dev/null | head -1 || true)
[ -n "$netlist" ] || { echo "synth: FAIL, no netlist"; exit 1; }
echo "synth: netlist $netlist"

# Time the netlist at the slow corner
lib_dir="$flow_home/platforms/asap7/lib/NLDM"
NETLIST="$netlist" LIB_DIR="$lib_dir" SDC="$root/syn/constraint.sdc" \
  sta -no_init -exit "$root/syn/sta_synth.tcl" > "$build/sta_synth.log" 2>&1 || {
  echo "synth: FAIL, timing run failed, see $build/sta_synth.log"
  tail -20 "$build/sta_synth.log"
  exit 1
}

cells=$(awk '/^ *CELLS|cells$|Number of cells/ {for (i=1;i<=NF;i++) if ($i ~ /^[0-9]+$/) n=$i} END {print n}' \
  "$build"/reports/asap7/tlr_top/*/synth_stat.txt 2>/dev/null || true)
wns=$(awk '/^wns/ {print $2}' "$build/sta_synth.log")
tns=$(awk '/^tns/ {print $2}' "$build/sta_synth.log")
[ -n "$wns" ] || { echo "synth: FAIL, no slack in the timing report"; exit 1; }
echo "synth: cells ${cells:-unknown}"
echo "synth: worst slack ${wns} ps, total negative slack ${tns} ps at the slow corner (1875 ps clock)"
grep -A60 "^Startpoint" "$build/sta_synth.log" | head -80 > "$build/worst_path.txt" || true
echo "synth: worst path in $build/worst_path.txt"
