#!/usr/bin/env bash
# Build and run the reorder buffer unit test on its named seeds
set -uo pipefail
cd "$(dirname "$0")/../../.." || exit 1
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

BUILD=${BUILD:-build/commit/rob_unit}
DEFINES=${DEFINES:-}
mkdir -p "$BUILD"

runs=(steady:11 mispredict:23 nocheckpoint:37 exceptions:41 control:53 pressure:67
  static:79 headrace:83 headrace:89)

# Take the runs of YSMT_UNIT_PARTS only
if [ -n "${YSMT_UNIT_PARTS:-}" ]; then
  read -r -a runs <<<"$YSMT_UNIT_PARTS"
  for run in "${runs[@]}"; do
    if ! [[ $run =~ ^(steady|mispredict|nocheckpoint|exceptions|control|static|headrace|pressure):[0-9]+$ ]]; then
      echo "rob unit: unknown part $run"
      exit 1
    fi
  done
fi

echo "rob unit: building in $BUILD"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -j "$YSMT_JOBS" -Wno-fatal -Wno-lint -Wno-style $DEFINES \
  -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS \
  -Irtl --top-module tb_rob -Mdir "$BUILD" -o tb_rob \
  rtl/ysmt_pkg.sv rtl/ysmt_ram_1r1w.sv rtl/ysmt_rob.sv rtl/ysmt_rob_commit.sv \
  rtl/ysmt_recovery.sv rtl/ysmt_retire.sv rtl/ysmt_commit_recovery.sv \
  dv/unit/rob/tb_rob.sv >"$BUILD/build.log" 2>&1; then
  cat "$BUILD/build.log"
  echo "rob unit: build failed"
  exit 1
fi

# Test, mode and log of one run
decode() {
  local run=$1
  test=${run%%:*}
  seed=${run##*:}
  mode=
  if [ "$test" = static ]; then
    test=control
    mode=+static=1
  fi
  log="$BUILD/${test}${mode:+_static}_s$seed.log"
}

# Start the runs, YSMT_JOBS at a time
declare -a pids
for index in "${!runs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$YSMT_JOBS" ]; do
    wait -n
  done
  decode "${runs[$index]}"
  echo "rob unit: running $test $mode seed $seed"
  # shellcheck disable=SC2086
  "$BUILD/tb_rob" +test="$test" +seed="$seed" $mode "$@" \
    $(coverage_file "unit_rob_${test}${mode:+_static}_s$seed") >"$log" 2>&1 &
  pids[$index]=$!
done

# Count every run once, in list order
passed=0
failed=0
for index in "${!runs[@]}"; do
  wait "${pids[$index]}"
  decode "${runs[$index]}"
  grep -E "tb_rob: (cycle|reset|[0-9]+ checks)|FAIL|Assertion|assertion|%Error" "$log" | head -20
  if grep -q "^1 passed, 0 failed$" "$log" && ! grep -q -E "assertion|%Error" "$log" &&
    coverage_written "unit_rob_${test}${mode:+_static}_s$seed"; then
    passed=$((passed + 1))
  else
    echo "rob unit: $test $mode seed $seed FAILED"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
