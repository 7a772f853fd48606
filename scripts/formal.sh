#!/usr/bin/env bash
# Run the SymbiYosys proofs in parallel and print the proof table

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=$(mkdir -p "${BUILD_DIR:-$root/build/formal}" && cd "${BUILD_DIR:-$root/build/formal}" && pwd)
jobs=${FORMAL_JOBS:-$(nproc)}

set_name=${FORMAL_SET:-ci}

# Task, .sby file, kind, properties. A reach task passes when it finds its
# witness trace, which shows that the bounded tasks beside it are not vacuous.
# The ci set runs in make formal. The deep set runs in make formal-deep and
# holds the tasks that take longer than about ten minutes on one core. The
# longest tasks of a set start first.
case "$set_name" in
  ci)
    tasks=(
      "response_stage2 tlr_fv_response.sby bounded P7 stage 2, from both ends active a delivery, fatal, rise, retrain, stall or restart within 48 cycles"
      "response_stage1 tlr_fv_response.sby bounded P7 stage 1, from any invariant state a delivery, fatal, rise, retrain, stall or both ends active within 48 cycles"
      "mark_reach   tlr_fv_mark.sby  reach      P1 marked flit delivered after a wrap and a replay"
      "quiet_bmc    tlr_fv_quiet.sby bounded    P6 delivery within 48 cycles of a quiet channel"
      "quiet_reach  tlr_fv_quiet.sby reach      P6 flit accepted while failing, delivered from a replay"
      "rbuf_prove   tlr_fv_rbuf.sby  induction  P3 acknowledge covers the freed entries"
      "end_window   tlr_fv_end.sby   induction  P4 at most WINDOW outstanding"
      "end_retry    tlr_fv_end.sby   bounded    P5 retry request leaves within 5 cycles"
      "end_reach    tlr_fv_end.sby   reach      P5 request leaves with window full and s_tx stalled"
      "rx_bmc       tlr_fv_rx.sby    bounded    P2 m_rx only after CRC and sequence checks"
      "rx_reach     tlr_fv_rx.sby    reach      P2 delivery after a bad flit"
      "pair_bmc     tlr_fv_pair.sby  bounded    P1 exactly once in order, P3 acknowledged only if delivered"
      "pair_reach   tlr_fv_pair.sby  reach      P1 deliveries at both ends"
      "pair_recovery tlr_fv_pair.sby reach      P1 delivery after a retry that succeeded"
      "mark_prove   tlr_fv_mark.sby  induction  P1 exactly once and in order, with no depth bound"
      "mark_prove_ba tlr_fv_mark.sby induction  P1 from B to A, exactly once and in order, with no depth bound"
      "mark_control tlr_fv_mark.sby  induction  P7 part one, control and flow invariants of both ends at the P7 settings"
      "response_reach tlr_fv_response.sby reach P7 part two starts with an end in retrain and a flit owed, and delivers"
      "response_stage1_reach tlr_fv_response.sby reach P7 stage 1 starts with an end in retrain and a flit owed, and ends with both ends active"
      "response_stage2_reach tlr_fv_response.sby reach P7 stage 2 starts at B's last try before fatal, and delivers after a timeout's length"
      "deep_p7_answer tlr_fv_deep.sby bounded   P7 link leaves retrain when the PHY answers a request at once"
      "fifo_depth3  tlr_fv_fifo.sby  induction  FIFO order, count and flags at DEPTH 3"
      "fifo_depth4  tlr_fv_fifo.sby  induction  FIFO order, count and flags at DEPTH 4"
      "fifo_depth5  tlr_fv_fifo.sby  induction  FIFO order, count and flags at DEPTH 5"
      "fifo_depth1  tlr_fv_fifo.sby  induction  FIFO order, count and flags at DEPTH 1"
      "fifo_reach   tlr_fv_fifo.sby  reach      FIFO word leaves the last slot after the FIFO filled behind it"
    )
    ;;
  deep)
    tasks=(
      "deep_p7      tlr_fv_deep.sby  bounded    P7 with short timeouts, through a retrain and the whole bound of 100"
      "deep_bmc     tlr_fv_deep.sby  bounded    P1 both ways with both packers and faults from reset, P7 (bound not reached)"
      "deep_p7_burst tlr_fv_deep.sby bounded    P7 after a burst up to a retrain, and no second retrain"
      "deep_p7_reach tlr_fv_deep.sby reach      P7 flit waits and is delivered in the quiet period after a retrain"
      "deep_retry   tlr_fv_deep.sby  reach      P1 request after the numbers wrap, replayed and delivered"
      "deep_p7_single tlr_fv_deep.sby bounded   P7 settings, one lost flit costs no retrain"
      "deep_wrap    tlr_fv_deep.sby  reach      P1 delivery after the numbers wrap"
    )
    ;;
  *)
    echo "formal: FAIL, unknown task set $set_name"
    exit 1
    ;;
esac

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL, $tool is not on PATH"
    exit 1
  fi
done

# Run one task and write its result line
run_task() {
  local name=$1 file=$2 kind=$3
  local task=${name#*_}
  local out=$build_dir/$name start end status depth rc cpu
  rm -rf "$out"
  echo "formal: starting $name"
  start=$(date +%s)
  (cd "$root/dv/formal" && TMPDIR=/tmp sby -f -d "$out" "$file" "$task") > "$build_dir/$name.log" 2>&1
  rc=$?
  end=$(date +%s)
  status=$(awk 'NR == 1 { print $1 }' "$out/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  if [ "$kind" = reach ]; then
    [ "$status" = FAIL ] && [ $rc -eq 0 ] && status=REACHED || status=MISSED
  elif [ $rc -ne 0 ] && [ "$status" = PASS ]; then
    status=ERROR
  fi
  depth=$(awk -v t="$task" '$1 == t":" && $2 == "depth" { print $3 }' "$root/dv/formal/$file")
  [ "$kind" = induction ] && depth=unbounded
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$out/logfile.txt" 2>/dev/null | tail -n 1)
  echo "formal: $name $status in $((end - start)) s"
  printf '%s %s %s %s %s %s\n' "$name" "$kind" "${depth:--}" "$status" "$((end - start))" "${cpu:--}" \
    > "$build_dir/$name.result"
}

# Keep at most $jobs tasks running
echo "formal: set $set_name, ${#tasks[@]} tasks, $jobs at a time, results in $build_dir"
total_start=$(date +%s)
for entry in "${tasks[@]}"; do
  read -r name file kind _ <<< "$entry"
  rm -f "$build_dir/$name.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_task "$name" "$file" "$kind" &
done
wait
total=$(($(date +%s) - total_start))

# Print the table and fail on anything but a pass
failed=0
echo
printf '%-14s %-9s %-9s %-7s %6s %6s  %s\n' task kind depth result secs cpu properties
for entry in "${tasks[@]}"; do
  read -r name file kind properties <<< "$entry"
  if [ -f "$build_dir/$name.result" ]; then
    read -r _ _ depth status secs cpu < "$build_dir/$name.result"
  else
    depth=- status=ERROR secs=- cpu=-
  fi
  case "$status" in PASS | REACHED) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-14s %-9s %-9s %-7s %6s %6s  %s\n' "$name" "$kind" "$depth" "$status" "$secs" "$cpu" \
    "$properties"
done
echo
echo "formal: $((${#tasks[@]} - failed)) passed, $failed failed, $total s on $jobs jobs"
[ "$failed" -eq 0 ]
