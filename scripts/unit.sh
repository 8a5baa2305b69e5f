#!/usr/bin/env bash
# Run the unit testbenches
set -uo pipefail
cd "$(dirname "$0")/.."

units=(free_list rename rob issue_queue)
passed=0
failed=0
mkdir -p build/unit

for unit in "${units[@]}"; do
  echo "unit: $unit"
  if [ ! -f "dv/unit/$unit/run.sh" ]; then
    echo "unit: $unit has no run script"
    failed=$((failed + 1))
    continue
  fi
  if bash "dv/unit/$unit/run.sh" >"build/unit/$unit.log" 2>&1; then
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
