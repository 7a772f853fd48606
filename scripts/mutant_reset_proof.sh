#!/usr/bin/env bash
# Prove a mutant equivalent to its unit from reset
#
# Exits 0 when the miter is proved, 1 when ABC finds a difference, and 2 when
# the proof cannot run or ends undecided.
set -euo pipefail
trap 'echo "proof: ERROR, a step failed"; exit 2' ERR

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:?mutant id}
build=$(mkdir -p "${BUILD_DIR:-$root/build/reset_proof}" && cd "${BUILD_DIR:-$root/build/reset_proof}" && pwd)/$id
export TMPDIR=/tmp

# Check the tools and the macro libraries
for tool in yosys yosys-abc python3; do
  command -v "$tool" > /dev/null || { echo "proof: ERROR, $tool is not on PATH"; exit 2; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "proof: ERROR, FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts"; exit 2; }
libs="$FLOW_HOME/platforms/asap7/lib/NLDM"
[ -f "$libs/fakeram7_256x256.lib" ] || { echo "proof: ERROR, no macro library in $libs"; exit 2; }
row=$(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv") || { echo "proof: ERROR, no row $id"; exit 2; }
IFS=$'\t' read -r _ file _ _ old new _ <<< "$row"
found=$(python3 "$root/scripts/mutant_lines.py" "$id" | cut -f3) ||
  { echo "proof: ERROR, the rows do not resolve to one line each"; exit 2; }
unit=$(basename "$file" .v)

# Apply the fault to a copy of the RTL
rm -rf "$build"
mkdir -p "$build/gate"
cp -r "$root/rtl" "$build/gate/rtl"
target=$build/gate/$file
[ "$found" != gone ] || { echo "proof: ERROR, line of $id is gone"; exit 2; }
OLD="$old" NEW="$new" LINE="$found" perl -i -pe \
  'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$target"
if cmp -s "$root/$file" "$target"; then
  echo "proof: ERROR, row $id did not change $file"
  exit 2
fi

# Read one side, flatten it and turn the macros into ports
rtl_list=$(sed -n 's/^\(rtl\/[^ ]*\.v\)$/\1/p' "$root/rtl/tlr.f" | grep -v tlr_top.v | tr '\n' ' ')
read_side() {
  echo "read_liberty -lib $libs/fakeram7_256x256.lib"
  echo "read_liberty -lib $libs/fakeram7_256x32.lib"
  echo "read_slang -I $1/rtl --top $unit $(for f in $rtl_list; do printf '%s/%s ' "$1" "$f"; done)"
  echo "hierarchy -top $unit"
  echo "proc; flatten; memory -nomap; memory_map; opt_clean"
  echo "expose -evert $unit/t:fakeram7_*"
  echo "rename $unit $2"
  echo "design -stash $2"
}

# Build the miter
# eqy cuts both designs at matching registers, so it cannot see that a changed
# reset value is overwritten before use. Compare the whole units instead, with
# the SRAM macros cut out: their inputs are compared like outputs and their
# read data is one free input shared by both copies.
echo "proof: building the miter of $unit and $id ($file:$found)"
{
  read_side "$root" gold
  read_side "$build/gate" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  echo "write_rtlil miter.il"
  echo "write_json ports.json"
} > "$build/miter.ys"
(cd "$build" && yosys -q -l miter.log miter.ys > /dev/null) ||
  { echo "proof: ERROR, yosys could not build the miter, see $build/miter.log"; exit 2; }

# Wrap the miter so that reset is asserted in the first cycle
python3 - "$build/ports.json" "$build/reset_first.v" <<'PY' || { echo "proof: ERROR, the reset wrapper was not written"; exit 2; }
import json
import sys

ports = json.load(open(sys.argv[1]))["modules"]["miter"]["ports"]
inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
if "in_rst_n" not in dict(inputs) or "in_clk" not in dict(inputs):
    sys.exit("proof: the miter has no in_clk or in_rst_n input")
lines = ["module reset_first ("] + [f"    {name}," for name, _ in inputs[:-1]]
lines += [f"    {inputs[-1][0]}", ");"]
for name, width in inputs:
    lines.append(f"  input {f'[{width - 1}:0] ' if width > 1 else ''}{name};")
lines += ["  reg first = 1'b1;", "  always @(posedge in_clk) first <= 1'b0;", "  miter u_miter ("]
connections = [f"      .{name}({'in_rst_n && !first' if name == 'in_rst_n' else name})" for name, _ in inputs]
lines += [",\n".join(connections), "  );", "endmodule"]
open(sys.argv[2], "w").write("\n".join(lines) + "\n")
PY

# Map the wrapped miter to an AIG
# Registers without a reset start at zero in both copies.
cat > "$build/aig.ys" <<'YS'
read_rtlil miter.il
read_verilog reset_first.v
hierarchy -top reset_first
proc
flatten
setundef -init -zero
opt -full
async2sync
techmap
opt -fast
dffunmap
setundef -undriven -anyseq
aigmap
opt_clean
write_aiger -zinit miter.aig
YS
(cd "$build" && yosys -q -l aig.log aig.ys > /dev/null 2>&1) ||
  { echo "proof: ERROR, yosys could not map the miter, see $build/aig.log"; exit 2; }

# Reduce the miter once by signal correspondence
echo "proof: running scorr"
(cd "$build" && timeout "${PROOF_TIME_LIMIT:-1800}" yosys-abc \
  -c "read_aiger miter.aig; print_stats; strash; scorr; print_stats; write_aiger reduced.aig" \
  > scorr.log 2>&1) || { echo "proof: ERROR, scorr did not finish, see $build/scorr.log"; exit 2; }
grep "i/o =" "$build/scorr.log" | sed 's/\x1b\[[0-9;]*m//g; s/^/proof: /'
latches=$(grep "i/o =" "$build/scorr.log" | tail -n 1 | sed -n 's/.*lat = *\([0-9]*\).*/\1/p')
[ -n "$latches" ] && [ -f "$build/reduced.aig" ] ||
  { echo "proof: ERROR, no reduced miter, see $build/scorr.log"; exit 2; }

verdict=undecided
if [ "$latches" = 0 ]; then
  # Decide a miter without registers by one SAT call, which pdr reports as undecided
  echo "proof: scorr removed every register, running sat"
  (cd "$build" && timeout "${PROOF_TIME_LIMIT:-1800}" yosys-abc \
    -c "read_aiger reduced.aig; sat" > sat.log 2>&1) || true
  grep -q "^UNSATISFIABLE" "$build/sat.log" && verdict=proved
  grep -q "^SATISFIABLE" "$build/sat.log" && verdict=differs
else
  # Run interpolation and pdr side by side and take the first decision.
  # Interpolation closes some miters at once on which pdr runs out of time
  # (M30), and pdr closes others (M26). Only a proof is taken from
  # interpolation, which stops at its own shorter limit.
  echo "proof: running interpolation and pdr"
  (cd "$build" && exec timeout "${PROOF_INT_LIMIT:-300}" yosys-abc \
    -c "read_aiger reduced.aig; int" > int.log 2>&1) &
  int_pid=$!
  (cd "$build" && exec timeout "${PROOF_TIME_LIMIT:-1800}" yosys-abc \
    -c "read_aiger reduced.aig; pdr" > abc.log 2>&1) &
  pdr_pid=$!
  pending=("$int_pid" "$pdr_pid")
  while [ "${#pending[@]}" -gt 0 ] && [ "$verdict" = undecided ]; do
    finished=""
    wait -n -p finished "${pending[@]}" || true
    [ -n "$finished" ] || break
    remaining=()
    for pid in "${pending[@]}"; do
      [ "$pid" = "$finished" ] || remaining+=("$pid")
    done
    pending=("${remaining[@]}")
    grep -q "Property proved" "$build/int.log" && verdict=proved
    grep -q "Property proved" "$build/abc.log" && verdict=proved
    grep -q "was asserted in frame" "$build/abc.log" && verdict=differs
  done
  kill "$int_pid" "$pdr_pid" 2> /dev/null || true
  wait "$int_pid" "$pdr_pid" 2> /dev/null || true
  grep -q "Property proved" "$build/int.log" && echo "proof: interpolation proved the miter"
  grep -q "Property proved" "$build/abc.log" && echo "proof: pdr proved the miter"
fi

case "$verdict" in
  proved)
    echo "proof: $id PASS, equivalent from reset"
    ;;
  differs)
    echo "proof: $id FAIL, the units differ, see $build/abc.log"
    grep -h -E "was asserted in frame|^SATISFIABLE" "$build"/abc.log "$build"/sat.log 2> /dev/null | tail -n 1 || true
    exit 1
    ;;
  *)
    echo "proof: $id UNDECIDED, see $build/abc.log"
    grep -E "Property|TIMEOUT|UNDECIDED" "$build/abc.log" | tail -3 || true
    exit 2
    ;;
esac
