#!/usr/bin/env bash
# Check the replay models with rumur
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
build="${root}/build/model"
models=(ysmt_lsu_protocol ysmt_replay_pipeline)

# Each model runs in under five minutes; a run past ten is stopped as hung
limit=600

# Check the tools
for tool in rumur gcc timeout; do
  if ! command -v "${tool}" > /dev/null; then
    echo "model: ${tool} not found (apt-get install rumur gcc)" >&2
    exit 1
  fi
done

mkdir -p "${build}"
status=0

for model in "${models[@]}"; do
  source_file="${root}/model/${model}.m"
  c_file="${build}/${model}.c"
  binary="${build}/${model}"
  log="${build}/${model}.log"

  # Generate and compile the verifier
  echo "model: ${model}: generating C"
  rumur --threads 2 --output "${c_file}" "${source_file}"
  echo "model: ${model}: compiling"
  gcc -std=c11 -O2 -mcx16 -o "${binary}" "${c_file}" -lpthread

  # Run it and keep the log
  echo "model: ${model}: running (log in ${log})"
  start=$(date +%s)
  set +e
  timeout "${limit}" "${binary}" --color=never > "${log}" 2>&1
  rc=$?
  set -e
  elapsed=$(( $(date +%s) - start ))

  # Report states, time and result
  grep -E "states, .* rules fired" "${log}" | sed "s/^[[:space:]]*/model: ${model}: /" || true
  grep -E "cover .* (hit|not hit)" "${log}" | sed "s/^[[:space:]]*/model: ${model}: /" || true
  if [[ ${rc} -eq 0 ]] && grep -q "No error found" "${log}"; then
    echo "model: ${model}: PASS in ${elapsed} s"
  else
    grep -A2 "error trace for" "${log}" | grep -v "^[[:space:]]*$" \
      | sed "s/^[[:space:]]*/model: ${model}: /" || true
    echo "model: ${model}: FAIL (exit ${rc}) in ${elapsed} s, see ${log}"
    status=1
  fi
done

exit "${status}"
