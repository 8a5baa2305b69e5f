#!/usr/bin/env bash
# Build and run the APB register unit test in the full and the small configuration
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/unit/regs
mkdir -p "$out"
small=(+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8)
passed=0
failed=0

run() {
  local name=$1 line
  shift
  echo "regs: building $name"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
    -Irtl "$@" --top-module tb_regs -Mdir "$out/$name" -o sim \
    rtl/ysmt_pkg.sv rtl/ysmt_regs.sv dv/unit/regs/tb_regs.sv >"$out/$name.build.log" 2>&1; then
    echo "regs: build of $name FAILED, see $out/$name.build.log"
    failed=$((failed + 1))
    return
  fi
  echo "regs: running $name"
  "$out/$name/sim" | tee "$out/$name.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/$name.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "regs: $name ended without a result"
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + ${line%% *}))
  line=${line#*, }
  failed=$((failed + ${line%% *}))
}

run full
run small "${small[@]}"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
