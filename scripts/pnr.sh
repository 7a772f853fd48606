#!/usr/bin/env bash
# ASAP7 layout of the units of tlr_top
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/pnr}
flow_home=${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}
all_units="tlr_rx tlr_rbuf tlr_tx tlr_csr tlr_lrsm tlr_rrsm tlr_init"
units=${UNITS:-$all_units}
jobs=${PNR_JOBS:-2}
export TMPDIR=/tmp

[ -f "$flow_home/Makefile" ] || { echo "pnr: FAIL, no flow at $flow_home"; exit 1; }
for unit in $units; do
  case " $all_units " in
    *" $unit "*) ;;
    *) echo "pnr: FAIL, $unit is not a unit of tlr_top (make pnr-top runs the flat top)"; exit 1 ;;
  esac
done
mkdir -p "$build"

# Take every unit from the shared configuration
flow() {
  local unit=$1
  shift
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/unit.mk" UNIT="$unit" \
    TLR_ROOT="$root" WORK_HOME="$build/$unit" FLOW_HOME="$flow_home" \
    NUM_CORES="${NUM_CORES:-4}" "$@"
}

# Lay out one unit and time it at both corners
layout() {
  local unit=$1
  local start=$SECONDS
  local summary="$build/$unit/reports/asap7/$unit/base/7_corners.txt"
  echo "pnr: $unit started"

  if ! flow "$unit" > "$build/$unit.log" 2>&1; then
    echo "pnr: $unit FAIL, the flow stopped, see $build/$unit.log"
    tail -5 "$build/$unit.log"
    return 1
  fi

  # Check the summary afterwards, because the flow's run target pipes through tee
  rm -f "$summary"
  flow "$unit" run RUN_SCRIPT="$root/syn/sta_corners.tcl" RUN_LOG_NAME_STEM=7_corners \
    > "$build/$unit.corners.log" 2>&1 || true
  if [ ! -s "$summary" ]; then
    echo "pnr: $unit FAIL, no corner timing, see $build/$unit.corners.log"
    return 1
  fi
  echo "pnr: $unit done in $(((SECONDS - start) / 60)) min"
  grep '^corners:' "$build/$unit.corners.log" | sed "s/^corners:/pnr: $unit/"
}

# Run a few units at a time
failed=0
running=0
for unit in $units; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || failed=1
    running=$((running - 1))
  fi
  layout "$unit" &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || failed=1
  running=$((running - 1))
done

# Tabulate all seven units, including those laid out by an earlier run, because
# the block is signed off only when every one of them meets its targets
echo "pnr: results"
python3 "$root/scripts/pnr_table.py" "$build" || failed=1
exit $failed
