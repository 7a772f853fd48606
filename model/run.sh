#!/usr/bin/env bash
# Model checks of the retry protocol and the replay pipeline

set -u

model_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build_dir="${MODEL_BUILD_DIR:-$(cd "$model_dir/../.." && pwd)/build/model}"
time_limit="${MODEL_TIME_LIMIT:-300}"
models=("$@")
if [ ${#models[@]} -eq 0 ]; then
  models=(tlr_msg tlr_msg_escalate tlr_pipe)
fi

mkdir -p "$build_dir" || exit 1
failed=0

for name in "${models[@]}"; do
  source_file="$model_dir/$name.m"
  c_file="$build_dir/$name.c"

  # Derive the escalation run from the message model. One try, one retrain
  # and three losses reach a retrain and an error after it in few states.
  if [ "$name" = tlr_msg_escalate ]; then
    source_file="$build_dir/$name.m"
    if ! sed -e 's/^  LOSS_BUDGET: 2;/  LOSS_BUDGET: 3;/' \
        -e 's/^  RESET_BUDGET: 1;/  RESET_BUDGET: 0;/' \
        -e 's/^  DROP_BUDGET: 1;/  DROP_BUDGET: 0;/' \
        -e 's/^  MAX_TRIES: 2;/  MAX_TRIES: 1;/' \
        "$model_dir/tlr_msg.m" >"$source_file" ||
      [ "$(grep -cE '^  (LOSS_BUDGET: 3|RESET_BUDGET: 0|DROP_BUDGET: 0|MAX_TRIES: 1);' "$source_file")" -ne 4 ]; then
      echo "model $name: FAIL (cannot derive from tlr_msg.m)"
      failed=1
      continue
    fi
  fi
  binary="$build_dir/$name"
  log="$build_dir/$name.log"

  # Generate the verifier
  echo "model $name: rumur"
  if ! rumur --threads 1 --colour off --pack-state off --output "$c_file" "$source_file"; then
    echo "model $name: FAIL (rumur)"
    failed=1
    continue
  fi

  # Compile it
  echo "model $name: cc"
  if ! cc -std=gnu11 -O2 -mcx16 -o "$binary" "$c_file" -lpthread; then
    echo "model $name: FAIL (cc)"
    failed=1
    continue
  fi

  # Run it under the time limit
  echo "model $name: checking (limit ${time_limit}s)"
  start=$(date +%s)
  timeout "$time_limit" "$binary" >"$log" 2>&1
  status=$?
  elapsed=$(($(date +%s) - start))

  # Report the result
  states=$(grep -Eo '[0-9]+ states' "$log" | tail -n 1)
  rules=$(grep -Eo '[0-9]+ rules fired' "$log" | tail -n 1)
  echo "model $name: ${states:-? states}, ${rules:-? rules fired}, ${elapsed}s"
  if [ $status -eq 124 ]; then
    echo "model $name: FAIL (timeout after ${time_limit}s)"
    failed=1
  elif [ $status -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "model $name: FAIL (see $log)"
    grep -E 'failed|error|Error' "$log" | head -n 5
    failed=1
  else
    echo "model $name: PASS"
  fi
done

exit $failed
