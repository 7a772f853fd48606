#!/usr/bin/env bash
# Flat tlr_top to global routing
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/pnr-top}
flow_home=${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}
design=tlr_top
reports=$build/$design/reports/asap7/$design/base
export TMPDIR=/tmp

[ -f "$flow_home/Makefile" ] || { echo "pnr-top: FAIL, no flow at $flow_home"; exit 1; }
mkdir -p "$build"

# Keep every module in synthesis, as make budget does. The layout is still
# flat, but each cell keeps its unit instance in its name (u_rx/...), which is
# how a path is split at the unit boundaries. Flat synthesis names most
# combinational cells and many nets between units anonymously.
flow() {
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    TLR_ROOT="$root" WORK_HOME="$build/$design" FLOW_HOME="$flow_home" \
    SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 NUM_CORES="${NUM_CORES:-2}" "$@"
}

# Read the RTL top with its units as black boxes, to count the nets between them
units="tlr_rx tlr_rbuf tlr_tx tlr_csr tlr_lrsm tlr_rrsm tlr_init"
rtl_files=$(sed -n 's|^\(rtl/[^ ]*\.v\)$|'"$root"'/\1|p' "$root/rtl/tlr.f" | tr '\n' ' ')
blackboxes=$(for unit in $units; do echo -n " --blackboxed-module $unit"; done)
models="$root/dv/models/fakeram7_256x256.v $root/dv/models/fakeram7_256x32.v"
if ! yosys -q -l "$build/$design.units.log" -p "read_slang -I$root/rtl $rtl_files $models \
  --top $design $blackboxes; hierarchy -top $design; select -module $design; \
  write_json -selected $build/$design.units.json" > /dev/null 2>&1; then
  echo "pnr-top: FAIL, Yosys could not read the RTL top, see $build/$design.units.log"
  exit 1
fi

# Place, build the clock tree and route globally
start=$SECONDS
echo "pnr-top: $design to global routing in $build/$design"
if ! flow grt > "$build/$design.log" 2>&1; then
  echo "pnr-top: FAIL, the flow stopped, see $build/$design.log"
  tail -5 "$build/$design.log"
  exit 1
fi
echo "pnr-top: global routing done in $(((SECONDS - start) / 60)) min"

# Time the global routes at both corners and measure the nets between units.
# The flow's run target pipes through tee, so check the reports instead.
rm -f "$reports/7_corners_grt.txt" "$reports/7_crossings_grt.txt"
flow run RUN_SCRIPT="$root/syn/sta_corners.tcl" RUN_LOG_NAME_STEM=7_corners_grt \
  TIMING_STAGE=grt > "$build/$design.corners.log" 2>&1 || true
grep '^corners:' "$build/$design.corners.log" | sed 's/^corners:/pnr-top:/' || true
for report in 7_corners_grt.txt 7_crossings_grt.txt; do
  if [ ! -s "$reports/$report" ]; then
    echo "pnr-top: FAIL, no $report, see $build/$design.corners.log"
    exit 1
  fi
done

# Tabulate the timing and the nets between units
echo "pnr-top: results"
python3 "$root/scripts/pnr_top_report.py" "$build"
