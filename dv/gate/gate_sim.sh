#!/usr/bin/env bash
# Run a four-thread top-level test on the engine netlist
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
source syn/asap7_libs.sh

synth=${GATE_SYNTH:-build/syn/engine}
test=${GATE_TEST:-mt4_random}
out=build/gate/sim
report=$out/report.txt
netlist=$synth/netlist.v

# Record a check that could not run or failed
fail() {
  echo "gate-sim: FAIL: $1"
  {
    echo "netlist: $netlist"
    echo "units at gate level: ${units:-unknown}"
    echo "test: $test"
    echo "status: fail"
    echo "reason: $1"
  } >"$report"
  exit 1
}
not_run() {
  fail "$1"
}

mkdir -p "$out/lib"
rm -f "$report"

# Check the tools and the synthesis run
for tool in yosys verilator gzip /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
for file in "$netlist" "$synth/synth.ys" "$synth/units.txt"; do
  [ -s "$file" ] || fail "missing $file, run make synth-engine first"
done
cells=$(awk '/^total cells/ {print $3}' "$synth/units.txt")
macros=$(awk '/^total macros/ {print $3}' "$synth/units.txt")
[ -n "$cells" ] && [ -n "$macros" ] || fail "no cell total in $synth/units.txt"

# Take the size defines of the synthesis run
defines=$(grep -oE -- '-D YSMT_[A-Z_]+=[0-9]+' "$synth/synth.ys" | grep -v YSMT_RAM_MACROS |
  sed -E 's/^-D /+define+/' | tr '\n' ' ')
echo "gate-sim: netlist $netlist, $cells cells, $macros macros, defines: ${defines:-none}"

# Flatten each unit onto the cell functions of the Liberty files
# Verilator does not read the UDP tables of the platform's flop models. A unit
# instantiated more than once has one netlist module per instance and cannot be
# taken alone.
unpack_ss_libs "$out/lib"
top=$(sed -nE 's/.*--top ([A-Za-z0-9_]+).*/\1/p' "$synth/synth.ys" | head -1)
[ -n "$top" ] || fail "no top module in $synth/synth.ys"
units=${GATE_UNITS:-$top}
read_cells=""
read_blackboxes=""
for lib in "${libs[@]}"; do
  read_cells+="read_liberty -ignore_miss_func $lib"$'\n'
  read_blackboxes+="read_liberty -lib $lib"$'\n'
done
gate_files=""
gate_cells=0
start=$(date +%s)
for unit in $units; do
  module=$(grep -oE "^module \\\\?$unit(\\\$[^ (]*)?[ (]" "$netlist" | sed -E 's/^module \\?//; s/[ (]$//')
  [ -n "$module" ] || fail "no module $unit in $netlist"
  [ "$(echo "$module" | wc -l)" -eq 1 ] || fail "$unit has several instances in $netlist"
  cat >"$out/$unit.ys" <<EOT
${read_blackboxes}read_verilog -lib dv/gate/ysmt_gate_regfile.v
read_verilog $netlist
hierarchy -top \\$module
flatten
tee -o $out/$unit.stat.txt stat
design -reset
${read_cells}read_verilog -lib dv/gate/ysmt_gate_regfile.v
read_verilog $netlist
hierarchy -check -top \\$module
flatten
opt_clean
rename -top $unit
write_verilog -noattr $out/${unit}_flat.v
EOT
  echo "gate-sim: flattening $unit ($module) with Yosys"
  /usr/bin/time -v -o "$out/${unit}_time.txt" yosys -q -l "$out/$unit.log" -s "$out/$unit.ys" \
    >/dev/null 2>&1 || fail "Yosys could not flatten $unit, see $out/$unit.log"
  unit_cells=$(awk '$2 ~ /_ASAP7_75t_R$|^fakeregfile_/ {count += $1} END {print count}' "$out/$unit.stat.txt")
  [ -n "$unit_cells" ] || fail "no cell count of $unit in $out/$unit.stat.txt"
  echo "gate-sim: $unit has $unit_cells cells"
  gate_cells=$((gate_cells + unit_cells))
  gate_files+="$out/${unit}_flat.v"$'\n'
done
flatten_time=$(($(date +%s) - start))
echo "gate-sim: flattened $gate_cells cells in $flatten_time s"

# Replace the RTL of the units by their netlists and the macro models
# The RTL still passes its parameters to the netlists, which have them fixed.
{
  if [ "$units" = ysmt_engine ]; then
    echo "+incdir+rtl"
    echo "rtl/ysmt_pkg.sv"
  else
    for unit in $units; do
      echo "rtl/$unit.sv"
    done | grep -vxF -f - rtl/ysmt_engine.f
  fi
  echo "dv/gate/ysmt_gate_regfile.v"
  echo -n "$gate_files"
} >"$out/engine.f"

# Build and run the test from random initial values
echo "gate-sim: building the testbench and running $test"
start=$(date +%s)
status=0
YSMT_BUILD=$out YSMT_FILELIST=$out/engine.f YSMT_TOP_OPT=${GATE_OPT:--O1} \
  YSMT_VERILATOR_ARGS="--x-initial unique --x-assign unique -Wno-PINNOTFOUND $defines" \
  YSMT_RUN_ARGS="+verilator+rand+reset+2" TEST_TIMEOUT=${GATE_TIMEOUT:-3600} \
  /usr/bin/time -v -o "$out/run_time.txt" bash dv/scripts/run_top.sh "$test" 2>&1 |
  tee "$out/run_top.log" || status=$?
elapsed=$(($(date +%s) - start))
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/run_time.txt")
[ -n "$peak_kb" ] || fail "no peak memory in $out/run_time.txt"
[ "$status" -eq 0 ] || fail "run_top.sh failed (exit $status), see $out/run_top.log"
test_time=$(sed -nE "s/^\[run_top\] $test: PASS \(([0-9]+) s\)$/\1/p" "$out/run_top.log")
[ -n "$test_time" ] || fail "no PASS line for $test in $out/run_top.log"
cycles=$(sed -nE "s/^$test: ([0-9]+ cycles, [0-9]+ retire slots).*/\1/p" "$out/logs/$test.log" | tail -1)
[ -n "$cycles" ] || fail "no cycle count in $out/logs/$test.log"

# Summarize
{
  echo "netlist: $netlist"
  echo "netlist cells: $cells, of which $macros are register-file macros"
  echo "units at gate level: $units"
  echo "gate-level cells: $gate_cells"
  echo "defines: ${defines:-none}"
  echo "test: $test"
  echo "status: pass"
  echo "simulated: $cycles"
  echo "flatten time: $flatten_time s"
  echo "build and run time: $elapsed s, of which the test $test_time s"
  echo "peak memory: $((peak_kb / 1024)) MiB"
} >"$report"
cat "$report"
echo "gate-sim: PASS"
