#!/usr/bin/env bash
# Run the unit testbenches side by side
set -uo pipefail
cd "$(dirname "$0")/.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

units=(free_list rename rob issue_queue regs)
passed=0
failed=0
mkdir -p build/unit

# Start every unit in the background, sharing the cores between them
declare -A pids
start() {
  local unit=$1 jobs=$2
  if [ ! -f "dv/unit/$unit/run.sh" ]; then
    echo "unit: $unit has no run script"
    return
  fi
  echo "unit: starting $unit"
  YSMT_JOBS=$jobs bash "dv/unit/$unit/run.sh" >"build/unit/$unit.log" 2>&1 &
  pids[$unit]=$!
}

# The register test builds first and alone, so that the other builds find the
# Verilator runtime in the compiler cache instead of compiling it side by side
regs_status=1
start regs "$YSMT_JOBS"
if [ -n "${pids[regs]:-}" ]; then
  wait "${pids[regs]}"
  regs_status=$?
fi
for unit in "${units[@]}"; do
  [ "$unit" = regs ] || start "$unit" $(((YSMT_JOBS + 1) / 2))
done

# Collect the results in list order
for unit in "${units[@]}"; do
  if [ -z "${pids[$unit]:-}" ]; then
    failed=$((failed + 1))
    continue
  fi
  if [ "$unit" = regs ]; then
    unit_status=$regs_status
  else
    wait "${pids[$unit]}"
    unit_status=$?
  fi
  if [ $unit_status -eq 0 ]; then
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
