#!/usr/bin/env bash
# Check the outputs of the engine netlist after reset from unknown values
set -uo pipefail
cd "$(dirname "$0")/../.."

synth=${GATE_SYNTH:-build/syn/engine}
reset_cycles=${GATE_X_RESET:-8}
check_cycles=${GATE_X_CYCLES:-200}
known_by=${GATE_X_KNOWN_BY:-0}
generic=${GATE_X_GENERIC:-0}
out=build/gate/x
if [ "$generic" = 1 ]; then
  out=build/gate/x_generic
  synth=$out/netlist
fi
report=$out/report.txt
netlist=$synth/netlist.v

# Record a check that could not run or failed
fail() {
  echo "gate-x: FAIL: $1"
  {
    printf 'netlist: %s\nstatus: fail\nreason: %s\n' "$netlist" "$1"
    [ ! -s "$out/fields.txt" ] || { echo "unknown fields at the end:" && sed 's/^unknown /  /' "$out/fields.txt"; }
  } >"$report"
  exit 1
}

mkdir -p "$out"
rm -f "$report" "$out/fields.txt"

# Check the tools
for tool in iverilog vvp /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done

if [ "$generic" = 1 ]; then
  # Map the RTL of this tree onto word-level cells
  # Case multiplexers and flop enables are turned into plain multiplexers, because the Verilog
  # that Yosys writes for them would treat an unknown select or enable as false and hide an
  # unknown value. The netlist has neither the optimizations nor the cells of the engine run,
  # so its unknown bits can differ from those of the engine netlist.
  command -v yosys >/dev/null || fail "yosys is not installed"
  mkdir -p "$synth"
  defines=$(for define in ${GATE_X_DEFINES:-}; do printf ' -D %s' "$define"; done)
  files=$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ')
  cat >"$synth/synth.ys" <<EOT
read_slang -D SYNTHESIS$defines -I rtl --top ysmt_engine $files
hierarchy -check -top ysmt_engine
proc
flatten
opt_clean
memory
pmuxtree
bwmuxmap
dffunmap
opt_clean
tee -o $synth/stat.txt stat
write_verilog -noattr $netlist
EOT
  echo "gate-x: mapping the RTL onto word-level cells ($synth)"
  /usr/bin/time -v -o "$synth/yosys_time.txt" yosys -q -l "$synth/yosys.log" -s "$synth/synth.ys" \
    >/dev/null 2>&1 || fail "Yosys failed, see $synth/yosys.log"
  cells=$(awk '$2 == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit} /Number of cells:/ {print $NF; exit}' \
    "$synth/stat.txt")
  [ -n "$cells" ] || fail "no cell count in $synth/stat.txt"
  cell_models=""
else
  # Check the cell models and the synthesis run
  [ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
  models=$FLOW_HOME/platforms/asap7/verilog/stdcell
  cell_models=$(ls "$models"/*RVT*.v "$models"/empty.v 2>/dev/null)
  [ "$(echo "$cell_models" | grep -c RVT)" -ge 5 ] || fail "missing RVT cell models in $models"
  [ -f "$models/empty.v" ] || fail "missing $models/empty.v"
  for file in "$netlist" "$synth/units.txt"; do
    [ -s "$file" ] || fail "missing $file, run make synth-engine first"
  done
  cells=$(awk '/^total cells/ {print $3}' "$synth/units.txt")
  [ -n "$cells" ] || fail "no cell total in $synth/units.txt"
fi

# Read the output widths of the netlist's top module
port_width() {
  local width
  width=$(awk -v port="$1" '
    /^module ysmt_engine\(/ {top = 1}
    top && /^endmodule/ {exit}
    top && $1 == "output" && $NF == port ";" {
      if (NF == 2) {print 1} else {split($2, range, /[\[:\]]/); print range[2] - range[3] + 1}
      exit
    }' "$netlist")
  [ -n "$width" ] || fail "no output $1 in the top module of $netlist"
  echo "$width"
}
params=()
for pair in AcceptW:fe_accept_o RedirectW:redirect_o IssueW:issue_o FlushW:flush_o \
  RetireW:retire_o RfReadW:rf_read_o StatusW:status_o; do
  width=$(port_width "${pair#*:}") || exit 1
  params+=(-P "ysmt_gate_reset_tb.${pair%%:*}=$width")
done
threads=$(grep -oE -- '-D YSMT_NUM_THREADS=[0-9]+' "$synth/synth.ys" | sed 's/.*=//')
rob_rows=$(grep -oE -- '-D YSMT_ROB_ROWS=[0-9]+' "$synth/synth.ys" | sed 's/.*=//')
for pair in "Threads=${threads:-4}" "RobRows=${rob_rows:-64}" "ResetCycles=$reset_cycles" "CheckCycles=$check_cycles" \
  "KnownBy=$known_by"; do
  params+=(-P "ysmt_gate_reset_tb.$pair")
done
echo "gate-x: netlist $netlist, $cells cells, ${params[*]}"

# Compile with the platform's cell models
echo "gate-x: compiling with Icarus"
start=$(date +%s)
# shellcheck disable=SC2086
/usr/bin/time -v -o "$out/compile_time.txt" iverilog -g2012 -o "$out/reset.vvp" \
  -s ysmt_gate_reset_tb "${params[@]}" dv/gate/ysmt_gate_reset_tb.v dv/gate/ysmt_gate_regfile.v \
  "$netlist" $cell_models >"$out/compile.log" 2>&1 || fail "Icarus could not compile, see $out/compile.log"
compile_time=$(($(date +%s) - start))
echo "gate-x: compiled in $compile_time s"

# Simulate from unknown values
echo "gate-x: simulating $reset_cycles cycles of reset and $check_cycles after it"
start=$(date +%s)
/usr/bin/time -v -o "$out/sim_time.txt" vvp -n "$out/reset.vvp" >"$out/sim.log" 2>&1 ||
  fail "vvp failed, see $out/sim.log"
sim_time=$(($(date +%s) - start))
grep '^gate-x:\|^ERROR' "$out/sim.log" | head -20
grep '^unknown ' "$out/sim.log" | grep -v ' at the end: ' >"$out/fields.txt"
grep -q '^PASS gate-x$' "$out/sim.log" || fail "$(sed -n 's/^FAIL gate-x: //p' "$out/sim.log" | grep . || echo "no verdict in $out/sim.log")"
known_from=$(sed -nE 's/^control outputs known from cycle (-?[0-9]+) after reset$/\1/p' "$out/sim.log")
data_unknown=$(sed -nE 's/^unknown data and status bits at the end: ([0-9]+)$/\1/p' "$out/sim.log")
unqualified=$(sed -nE 's/^unknown bits not qualified at the end: ([0-9]+)$/\1/p' "$out/sim.log")
[ -n "$known_from" ] && [ -n "$data_unknown" ] && [ -n "$unqualified" ] ||
  fail "no summary in $out/sim.log"
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/compile_time.txt" "$out/sim_time.txt" | sort -n | tail -1)

# Summarize
{
  echo "netlist: $netlist"
  echo "cells: $cells"
  echo "status: pass"
  echo "reset: $reset_cycles cycles, then $check_cycles cycles checked"
  echo "control outputs known from cycle: $known_from after the release (limit $known_by)"
  echo "unknown data and status bits at the end: $data_unknown"
  echo "unknown bits not qualified at the end: $unqualified"
  echo "compile time: $compile_time s"
  echo "simulation time: $sim_time s"
  echo "peak memory: $((peak_kb / 1024)) MiB"
  echo "unknown fields at the end:"
  sed 's/^unknown /  /' "$out/fields.txt"
} >"$report"
cat "$report"
echo "gate-x: PASS"
