#!/usr/bin/env bash
# Build and run the free-list unit test in three configurations
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/rename/free_list
mkdir -p "$out"
small=(+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8)
status=0

run() {
  local name=$1
  shift
  echo "free_list: building $name"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -Irtl "$@" --top-module tb_free_list -Mdir "$out/$name" -o sim \
      rtl/ysmt_pkg.sv rtl/ysmt_free_list.sv dv/unit/free_list/tb_free_list.sv \
      >"$out/$name.build.log" 2>&1; then
    echo "free_list: build of $name FAILED, see $out/$name.build.log"
    status=1
    return
  fi
  echo "free_list: running $name"
  "$out/$name/sim" +verilator+rand+reset+2 | tee "$out/$name.log"
  if [ "${PIPESTATUS[0]}" -ne 0 ] || ! grep -q '^[0-9]* passed, 0 failed$' "$out/$name.log"; then
    echo "free_list: $name FAILED"
    status=1
  fi
}

run int
run fp +define+TB_FP
run int_small "${small[@]}"
run fp_small +define+TB_FP "${small[@]}"

exit $status
