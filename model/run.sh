#!/usr/bin/env bash
# Replay and LSU models in rumur
set -uo pipefail
cd "$(dirname "$0")/.."
build=build/model
limit=300
status=0
mkdir -p "$build"
for tool in rumur gcc timeout; do
  command -v "$tool" >/dev/null || { echo "model: $tool not found (apt-get install rumur gcc)"; exit 1; }
done

# Name, source and the rumur options of each model
models=(
  "ysmt_lsu_protocol model/ysmt_lsu_protocol.m"
  "ysmt_replay_pipeline model/ysmt_replay_pipeline.m"
  "ysmt_lsu_order model/lsu/ysmt_lsu_order.m --pack-state off --deadlock-detection stuck"
  "ysmt_lsu_pipeline model/lsu/ysmt_lsu_pipeline.m --pack-state off"
)

for entry in "${models[@]}"; do
  read -r model source options <<<"$entry"
  log=$build/$model.log
  begin=$SECONDS

  # Generate and compile the verifier
  echo "model: $model: generating and compiling the verifier"
  # shellcheck disable=SC2086
  if ! rumur --threads 2 $options --output "$build/$model.c" "$source" ||
    ! gcc -std=c11 -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    echo "model: $model: FAIL, no verifier"
    status=1
    continue
  fi

  # Run it, and fail a run past five minutes, because the model must then be cut down
  echo "model: $model: running (log in $log)"
  start=$SECONDS
  timeout $limit "$build/$model" --color=never >"$log" 2>&1
  rc=$?
  grep -E "states, .* rules fired|cover .* (hit|not hit)" "$log" | sed "s/^[[:space:]]*/model: $model: /"
  if [ $rc -eq 124 ]; then
    echo "model: $model: FAIL, stopped after $limit s, see $log"
    status=1
  elif [ $rc -eq 0 ] && grep -q "No error found" "$log"; then
    echo "model: $model: PASS, run $((SECONDS - start)) s, with generation $((SECONDS - begin)) s"
  else
    grep -A2 "error trace for" "$log" | grep -v "^[[:space:]]*$" | sed "s/^[[:space:]]*/model: $model: /"
    echo "model: $model: FAIL (exit $rc) in $((SECONDS - begin)) s, see $log"
    status=1
  fi
done
exit $status
