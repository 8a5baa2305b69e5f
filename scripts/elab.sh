#!/usr/bin/env bash
# Elaboration of the whole design in Yosys
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
files=$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ')

# Fail on a latch, a combinational loop, an undriven or a multiply driven net
echo "elab: reading the design through slang"
yosys -q -l build/elab/elab.log -p "
  read_slang -D SYNTHESIS -I rtl --top ysmt_engine $files
  hierarchy -check -top ysmt_engine
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
  check -assert
  stat
" >/dev/null
grep -E 'Found and reported|problems' build/elab/elab.log || true
echo "elab: no latch, no combinational loop, no undriven or multiply driven net"
