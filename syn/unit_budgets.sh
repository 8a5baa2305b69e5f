#!/usr/bin/env bash
# Write the unit budgets of the engine netlist
set -euo pipefail
cd "$(dirname "$0")/.."
source syn/asap7_libs.sh

engine=${ENGINE_RUN:-build/syn/engine}
out=build/budgets

# Stop on a missing input
not_run() {
  echo "unit-budgets: NOT RUN: $1"
  exit 1
}
command -v sta >/dev/null || not_run "sta is not installed"
[ -n "${FLOW_HOME:-}" ] || not_run "FLOW_HOME is not set"
[ -f "$engine/netlist.v" ] || not_run "no engine netlist in $engine"
rm -rf "$out"
mkdir -p "$out/lib"

# Unpack the slow-corner libraries
unpack_ss_libs "$out/lib"
macro_libs=""
for name in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
  macro_libs+=" $FLOW_HOME/platforms/asap7/lib/NLDM/$name.lib"
done

# Time the engine and write one fragment per unit instance
cat >"$out/budgets.tcl" <<EOT
foreach lib {${libs[*]} $macro_libs} {
  read_liberty \$lib
}
read_verilog $engine/netlist.v
link_design ysmt_engine
read_sdc syn/constraints.sdc
source syn/unit_budgets.tcl
report_checks -path_delay max -format end > $out/engine_check.txt
foreach unit [unit_instances] {
  write_unit_budget \$unit $out
}
EOT
echo "unit-budgets: timing $engine/netlist.v at the slow corner"
sta -no_init -no_splash -exit "$out/budgets.tcl" 2>&1 | grep -v '^Warning 1212' | tee "$out/sta.log"
ls "$out"/u_*.sdc >/dev/null 2>&1 || not_run "no fragment written, see $out/sta.log"
