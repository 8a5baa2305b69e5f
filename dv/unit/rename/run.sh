#!/usr/bin/env bash
# Build and run the rename cluster test in the full and the small configuration
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/rename/cluster
mkdir -p "$out"
small=(+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8)
files=(rtl/ysmt_pkg.sv rtl/ysmt_ram_1r1w.sv rtl/ysmt_free_list.sv rtl/ysmt_busy_table.sv
  rtl/ysmt_map_table.sv rtl/ysmt_checkpoint.sv rtl/ysmt_partition.sv rtl/ysmt_dispatch.sv rtl/ysmt_rename.sv
  rtl/ysmt_rename_dispatch.sv dv/unit/rename/tb_rename.sv)
status=0

run() {
  local name=$1
  shift
  echo "rename: building $name"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -Irtl "$@" --top-module tb_rename -Mdir "$out/$name" -o sim "${files[@]}" \
      >"$out/$name.build.log" 2>&1; then
    echo "rename: build of $name FAILED, see $out/$name.build.log"
    status=1
    return
  fi
  echo "rename: running $name"
  "$out/$name/sim" +verilator+rand+reset+2 | tee "$out/$name.log"
  if [ "${PIPESTATUS[0]}" -ne 0 ] || ! grep -q '^[0-9]* passed, 0 failed$' "$out/$name.log"; then
    echo "rename: $name FAILED"
    status=1
  fi
}

run full
run small "${small[@]}"

exit $status
