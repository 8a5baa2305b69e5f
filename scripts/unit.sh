#!/usr/bin/env bash
# Run the unit testbenches side by side
set -uo pipefail
cd "$(dirname "$0")/.."

units=(free_list rename rob issue_queue regs)
passed=0
failed=0
mkdir -p build/unit

# Start every unit in the background
declare -A pids
for unit in "${units[@]}"; do
  if [ ! -f "dv/unit/$unit/run.sh" ]; then
    echo "unit: $unit has no run script"
    continue
  fi
  echo "unit: starting $unit"
  bash "dv/unit/$unit/run.sh" >"build/unit/$unit.log" 2>&1 &
  pids[$unit]=$!
done

# Collect the results in list order
for unit in "${units[@]}"; do
  if [ -z "${pids[$unit]:-}" ]; then
    failed=$((failed + 1))
    continue
  fi
  if wait "${pids[$unit]}"; then
    echo "unit: $unit passed"
    passed=$((passed + 1))
  else
    echo "unit: $unit FAILED, see build/unit/$unit.log"
    tail -n 20 "build/unit/$unit.log"
    failed=$((failed + 1))
  fi
done

echo "unit: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
