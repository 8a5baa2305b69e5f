#!/usr/bin/env bash
# Elaboration of the engine and of the LSU in Yosys
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

# Fail on a latch, a combinational loop, an undriven or a multiply driven net
elab() {
  local top=$1 log=build/elab/$2.log files
  files=$(grep -v '^+incdir' "$3" | tr '\n' ' ')
  echo "elab: reading $top through slang"
  if ! yosys -q -l "$log" -p "
    read_slang -D SYNTHESIS -I rtl --top $top $files
    hierarchy -check -top $top
    proc
    flatten
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
    check -assert
    stat
  " >/dev/null 2>&1; then
    grep -E 'ERROR|Warning' "$log" | head -20
    echo "elab: $top FAILED, see $log"
    return 1
  fi
  grep -E 'Found and reported|problems' "$log" || true
  echo "elab: $top has no latch, no combinational loop, no undriven or multiply driven net"
}

# Check both blocks side by side
elab ysmt_lsu elab_lsu rtl/lsu/ysmt_lsu.f &
lsu=$!
status=0
elab ysmt_engine elab rtl/ysmt_engine.f || status=1
wait $lsu || status=1
exit $status
