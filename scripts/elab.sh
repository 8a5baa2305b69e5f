#!/usr/bin/env bash
# Elaborate the whole design in Yosys and check the netlist
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
files=$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ')
log=build/elab/elab.log

echo "elab: reading the design through slang"
yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS -I rtl --top ysmt_engine $files
  hierarchy -check -top ysmt_engine
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
  check -assert
  stat
" >/dev/null

# Report the checks that ran
grep -E 'Found and reported|problems' "$log" || true
echo "elab: no latch, no combinational loop, no undriven or multiply driven net"
