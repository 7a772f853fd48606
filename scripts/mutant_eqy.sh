#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original unit with eqy
#
# Usage: mutant_eqy.sh ID
# Applies row ID of dv/mutants/mutants.tsv to a copy of its file and asks eqy
# whether the mutated unit equals the original. The SRAM macros are black boxes.
# Exits 0 when every partition is proved equivalent, 1 when eqy finds a
# difference, and 2 when the proof cannot run or ends undecided.
set -euo pipefail
trap 'echo "eqy: ERROR, a step failed"; exit 2' ERR

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:?mutant id}
build=$(mkdir -p "${BUILD_DIR:-$root/build/eqy}" && cd "${BUILD_DIR:-$root/build/eqy}" && pwd)/$id

# Check the tools and the macro libraries
for tool in eqy yosys python3; do
  command -v "$tool" > /dev/null || { echo "eqy: ERROR, $tool is not on PATH"; exit 2; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "eqy: ERROR, FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts"; exit 2; }
libs="$FLOW_HOME/platforms/asap7/lib/NLDM"
[ -f "$libs/fakeram7_256x256.lib" ] || { echo "eqy: ERROR, no macro library in $libs"; exit 2; }
row=$(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv") || { echo "eqy: ERROR, no row $id"; exit 2; }
IFS=$'\t' read -r _ file _ _ old new _ <<< "$row"
found=$(python3 "$root/scripts/mutant_lines.py" "$id" | cut -f3) ||
  { echo "eqy: ERROR, the rows do not resolve to one line each"; exit 2; }
unit=$(basename "$file" .v)

# Apply the fault to a copy of the RTL
rm -rf "$build"
mkdir -p "$build/gate"
cp -r "$root/rtl" "$build/gate/rtl"
target=$build/gate/$file
[ "$found" != gone ] || { echo "eqy: ERROR, line of $id is gone"; exit 2; }
OLD="$old" NEW="$new" LINE="$found" perl -i -pe \
  'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$target"

rtl_list=$(sed -n 's/^\(rtl\/[^ ]*\.v\)$/\1/p' "$root/rtl/tlr.f" | grep -v tlr_top.v | tr '\n' ' ')
read_design() {
  echo "read_liberty -lib $libs/fakeram7_256x256.lib"
  echo "read_liberty -lib $libs/fakeram7_256x32.lib"
  echo "read_slang -I $1/rtl --top $unit $(for f in $rtl_list; do printf '%s/%s ' "$1" "$f"; done)"
  echo "prep -top $unit"
  echo "memory_map"
}

cat > "$build/$id.eqy" <<EQY
[gold]
$(read_design "$root")

[gate]
$(read_design "$build/gate")

[strategy sat]
use sat
depth 2
EQY

echo "eqy: proving $id ($file:$found) against the original $unit"
status=0
(cd "$build" && timeout "${PROOF_TIME_LIMIT:-1800}" eqy -j "${EQY_JOBS:-4}" -f "$id.eqy" > eqy.log 2>&1) ||
  status=$?

# Judge by the summary line and the status of each partition
if [ "$status" -eq 0 ] && grep -q "Successfully proved designs equivalent" "$build/eqy.log"; then
  echo "eqy: $id PASS, equivalent"
elif grep -qx "FAIL" "$build/$id"/strategies/*/*/status 2> /dev/null; then
  echo "eqy: $id FAIL, a partition differs, see $build/eqy.log"
  grep "Failed to prove" "$build/eqy.log" | tail -3 || true
  exit 1
else
  [ "$status" -eq 124 ] && echo "eqy: $id timed out"
  echo "eqy: $id UNDECIDED, see $build/eqy.log"
  tail -5 "$build/eqy.log"
  exit 2
fi
