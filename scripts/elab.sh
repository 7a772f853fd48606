#!/usr/bin/env bash
# Elaborate the whole design in Yosys and check its structure
set -euo pipefail

out_dir=${1:-build/elab}
flow_home=${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}
libs="$flow_home/platforms/asap7/lib/NLDM"
mkdir -p "$out_dir"

rtl_files=$(sed -n 's/^\(rtl\/[^ ]*\.v\)$/\1/p' rtl/tlr.f | tr '\n' ' ')
for lib in "$libs/fakeram7_256x256.lib" "$libs/fakeram7_256x32.lib"; do
  [ -f "$lib" ] || { echo "elab: FAIL, missing $lib"; exit 1; }
done

echo "elab: reading $(echo "$rtl_files" | wc -w) RTL files with read_slang"
cat > "$out_dir/elab.ys" <<YS
read_liberty -lib $libs/fakeram7_256x256.lib
read_liberty -lib $libs/fakeram7_256x32.lib
read_slang -I rtl --top tlr_top $rtl_files
hierarchy -check -top tlr_top
proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
stat
YS

# Run Yosys and fail on any latch, loop, undriven or multiply driven net
if ! TMPDIR=/tmp yosys -q -l "$out_dir/elab.log" -s "$out_dir/elab.ys" > /dev/null; then
  echo "elab: FAIL, see $out_dir/elab.log"
  grep -iE "error|warning|found" "$out_dir/elab.log" | head -40
  exit 1
fi
if grep -qiE "^warning" "$out_dir/elab.log"; then
  echo "elab: FAIL, Yosys warnings:"
  grep -iE "^warning" "$out_dir/elab.log" | head -40
  exit 1
fi
cells=$(awk '$2 == "cells" {n=$1} END {print n}' "$out_dir/elab.log")
echo "elab: PASS, no latch, loop, undriven or multiply driven net ($cells cells before synthesis)"
