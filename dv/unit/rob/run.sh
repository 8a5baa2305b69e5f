#!/bin/sh
# Build and run the reorder buffer unit test on its named seeds
set -e
cd "$(dirname "$0")/../../.."
BUILD=${BUILD:-build/commit/rob_unit}
DEFINES=${DEFINES:-}
mkdir -p "$BUILD"
echo "rob unit: building in $BUILD"
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $DEFINES \
  -Irtl --top-module tb_rob -Mdir "$BUILD" -o tb_rob \
  rtl/ysmt_pkg.sv rtl/ysmt_ram_1r1w.sv rtl/ysmt_rob.sv rtl/ysmt_rob_commit.sv \
  rtl/ysmt_recovery.sv rtl/ysmt_retire.sv rtl/ysmt_commit_recovery.sv \
  dv/unit/rob/tb_rob.sv > "$BUILD/build.log" 2>&1 || { cat "$BUILD/build.log"; exit 1; }
status=0
for run in steady:11 mispredict:23 nocheckpoint:37 exceptions:41 control:53 pressure:67 \
  static:79 headrace:83 headrace:89; do
  test=${run%%:*}
  seed=${run##*:}
  mode=
  if [ "$test" = static ]; then
    test=control
    mode=+static=1
  fi
  echo "rob unit: running $test $mode seed $seed"
  "$BUILD/tb_rob" +test=$test +seed=$seed $mode "$@" > "$BUILD/$test$mode.log" 2>&1 || true
  log="$BUILD/$test$mode.log"
  grep -E "tb_rob: (cycle|reset)|FAIL|passed|Assertion|assertion|%Error" "$log" | head -20
  if ! grep -q " 0 failed" "$log" || grep -q -E "assertion|%Error" "$log"; then
    status=1
  fi
done
exit $status
