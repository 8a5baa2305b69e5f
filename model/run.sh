#!/usr/bin/env bash
# Replay models in rumur
set -uo pipefail
cd "$(dirname "$0")/.."
build=build/model
status=0
mkdir -p "$build"
for tool in rumur gcc timeout; do
  command -v "$tool" >/dev/null || { echo "model: $tool not found (apt-get install rumur gcc)"; exit 1; }
done

for model in ysmt_lsu_protocol ysmt_replay_pipeline; do
  log=$build/$model.log
  begin=$SECONDS

  # Generate and compile the verifier
  echo "model: $model: generating and compiling the verifier"
  if ! rumur --threads 2 --output "$build/$model.c" "model/$model.m" ||
    ! gcc -std=c11 -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    echo "model: $model: FAIL, no verifier"
    status=1
    continue
  fi

  # Run it, and stop a run past ten minutes as hung, because each model takes under five
  echo "model: $model: running (log in $log)"
  timeout 600 "$build/$model" --color=never >"$log" 2>&1
  rc=$?
  grep -E "states, .* rules fired|cover .* (hit|not hit)" "$log" | sed "s/^[[:space:]]*/model: $model: /"
  if [ $rc -eq 0 ] && grep -q "No error found" "$log"; then
    echo "model: $model: PASS in $((SECONDS - begin)) s"
  else
    grep -A2 "error trace for" "$log" | grep -v "^[[:space:]]*$" | sed "s/^[[:space:]]*/model: $model: /"
    echo "model: $model: FAIL (exit $rc) in $((SECONDS - begin)) s, see $log"
    status=1
  fi
done
exit $status
