#!/usr/bin/env bash
# Build and run the replay buffer unit testbench on fixed seeds.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/unit_rbuf}"
seeds="${SEEDS:-1 2 3}"
cycles="${CYCLES:-20000}"

sources=(
  "$root/rtl/tlr_secded_enc.v"
  "$root/rtl/tlr_secded_dec.v"
  "$root/rtl/tlr_fifo.v"
  "$root/rtl/tlr_sram_sp.v"
  "$root/rtl/tlr_rbuf.v"
  "$root/dv/models/fakeram7_256x256.v"
  "$root/dv/models/fakeram7_256x32.v"
  "$root/dv/checkers/tlr_fifo_sva.sv"
  "$root/dv/checkers/tlr_rbuf_sva.sv"
  "$here/tb_rbuf.sv"
)

mkdir -p "$build"
status=0

configs=("8 64" "4 4")

# Build every configuration at once
build_config() {
  local seq_w=$1 window=$2
  local name="seq${seq_w}_win${window}"
  # UNIT_VERILATOR_FLAGS adds options (coverage)
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -j 2 \
    -Wall ${UNIT_VERILATOR_FLAGS:-} \
    -I"$root/rtl" --top-module tb_rbuf \
    -GSEQ_W="$seq_w" -GWINDOW="$window" \
    --Mdir "$build/$name" -o Vtb_rbuf "${sources[@]}" >"$build/$name.build.log" 2>&1
}
pids=()
for config in "${configs[@]}"; do
  read -r seq_w window <<<"$config"
  echo "building seq${seq_w}_win${window} in $build/seq${seq_w}_win${window}"
  build_config "$seq_w" "$window" &
  pids+=($!)
done

# Run each configuration that built
for index in "${!configs[@]}"; do
  read -r seq_w window <<<"${configs[$index]}"
  name="seq${seq_w}_win${window}"
  mdir="$build/$name"
  if ! wait "${pids[$index]}"; then
    echo "FAIL build $name (see $build/$name.build.log)"
    status=1
    continue
  fi

  for seed in $seeds; do
    log="$build/$name.seed$seed.log"
    echo "running $name seed $seed"
    coverage_file=()
    [[ -n "${COVERAGE_DIR:-}" ]] && coverage_file=(+verilator+coverage+file+"$COVERAGE_DIR/rbuf_${name}_${seed}.dat")
    if ! "$mdir/Vtb_rbuf" +seed="$seed" +cycles="$cycles" "${coverage_file[@]}" >"$log" 2>&1; then
      echo "FAIL $name seed $seed (simulator exited with an error, see $log)"
      status=1
    fi
    grep -E '^(PASS|FAIL) | rewinds, |passed, .* failed' "$log" | sed "s/^/  /"
    summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)"
    if [[ -z "$summary" ]]; then
      echo "FAIL $name seed $seed (no summary line)"
      status=1
    elif [[ "$summary" != *" 0 failed" ]]; then
      status=1
    fi
  done
done

if [[ $status -eq 0 ]]; then echo "rbuf unit tests passed"; else echo "rbuf unit tests failed"; fi
exit $status
