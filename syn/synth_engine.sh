#!/usr/bin/env bash
# Synthesize and time the whole engine
set -euo pipefail
cd "$(dirname "$0")/.."
source syn/asap7_libs.sh

top=${SYNTH_TOP:-ysmt_engine}
synth_limit=${SYNTH_ENGINE_LIMIT:-10800}
period=3125
out=build/syn/engine
[ "$top" = ysmt_engine ] || out=build/syn/engine_$top
out=${SYNTH_OUT:-$out}

# Size defines of a reduced build, for example YSMT_INT_SPARE=8
size_defines=""
for define in ${SYNTH_DEFINES:-}; do
  size_defines+=" -D $define"
done
report=$out/report.txt
rm -rf "$out"
mkdir -p "$out/lib"

# Record a run that could not be measured
not_run() {
  echo "synth-engine: NOT RUN: $1"
  {
    echo "top: $top"
    echo "status: not run"
    echo "reason: $1"
  } >"$report"
  exit 1
}

# Check the tools and the PDK
for tool in yosys sta timeout python3; do
  command -v "$tool" >/dev/null || not_run "$tool is not installed"
done
[ -x /usr/bin/time ] || not_run "/usr/bin/time is not installed"
[ -n "${FLOW_HOME:-}" ] || not_run "FLOW_HOME is not set"
lib_src=$FLOW_HOME/platforms/asap7/lib/NLDM

# Unpack the RVT slow-corner libraries
echo "synth-engine: unpacking ASAP7 RVT SS libraries"
unpack_ss_libs "$out/lib"

# Collect the register-file macros
# The macro libraries carry a single corner, which is used for every corner.
macro_libs=()
for name in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
  src=$lib_src/$name.lib
  [ -f "$src" ] || not_run "missing macro library $name"
  [ -f "$FLOW_HOME/platforms/asap7/lef/$name.lef" ] || not_run "missing macro LEF $name"
  macro_libs+=("$src")
done

# Build the Yosys arguments
# The excluded cells are the platform's own don't-use list.
dont_use=""
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do
  dont_use+=" -dont_use $pattern"
done
lib_args=""
for lib in "${libs[@]}"; do
  lib_args+=" -liberty $lib"
done
stat_args="$lib_args"
read_macros=""
for lib in "${macro_libs[@]}"; do
  stat_args+=" -liberty $lib"
  read_macros+="read_liberty -lib $lib"$'\n'
done
read_cells=""
for lib in "${libs[@]}"; do
  read_cells+="read_liberty -lib $lib"$'\n'
done
files="$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ')"

cat >"$out/abc.constr" <<EOT
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
EOT

# Write the synthesis script
# The hierarchy is kept, so every cell stays inside its unit for the statistics and
# the path report. This matches a layout that is built unit by unit.
cat >"$out/synth.ys" <<EOT
$read_macros
read_slang --keep-hierarchy -D SYNTHESIS -D YSMT_RAM_MACROS$size_defines -I rtl --top $top $files
hierarchy -check -top $top
synth -top $top
rename -wire
dfflibmap -liberty $seq_lib $dont_use
opt
setundef -zero
abc -D $period -constr $out/abc.constr $lib_args $dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
$read_cells
tee -o $out/check.txt check
tee -o $out/stat.txt stat -top $top $stat_args
tee -q -o $out/stat.json stat -json -top $top $stat_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOT

# Synthesize
echo "synth-engine: synthesizing $top with register-file macros, limit ${synth_limit} s"
start=$(date +%s)
status=0
timeout "$synth_limit" /usr/bin/time -v -o "$out/yosys_time.txt" \
  yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
if [ "$status" -eq 124 ]; then
  not_run "synthesis did not finish in $((synth_limit / 60)) minutes"
elif [ "$status" -ne 0 ]; then
  not_run "Yosys failed (exit $status), see $out/yosys.log"
fi
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/yosys_time.txt")
[ -n "$peak_kb" ] || not_run "no peak memory in $out/yosys_time.txt"
echo "synth-engine: synthesis done in ${elapsed} s, peak memory $((peak_kb / 1024)) MiB"
problems=$(awk '/Found and reported/ {print $4; exit}' "$out/check.txt")
[ -n "$problems" ] || not_run "no result from the Yosys netlist check"

# Sum the cells of every unit
python3 syn/engine_stat.py "$out/stat.json" "$top" >"$out/units.txt" ||
  not_run "could not read the Yosys statistics"
cells=$(awk '/^total cells/ {print $3}' "$out/units.txt")
area=$(awk '/^total area/ {print $3}' "$out/units.txt")
macros=$(awk '/^total macros/ {print $3}' "$out/units.txt")
[ -n "$cells" ] && [ -n "$area" ] || not_run "no total in the unit statistics"

# Write the timing script
cat >"$out/sta.tcl" <<EOT
foreach lib {${libs[*]} ${macro_libs[*]}} {
  read_liberty \$lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraints.sdc
source syn/engine_paths.tcl
engine_paths $out $period
EOT

# Time the netlist
echo "synth-engine: timing with OpenSTA at $period ps"
start=$(date +%s)
status=0
timeout "$synth_limit" /usr/bin/time -v -o "$out/sta_time.txt" \
  sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1 || status=$?
sta_elapsed=$(($(date +%s) - start))
[ "$status" -ne 124 ] || not_run "timing did not finish in $((synth_limit / 60)) minutes"
[ "$status" -eq 0 ] || not_run "OpenSTA failed (exit $status), see $out/sta.log"
grep -q '^worst: slack' "$out/sta.log" || not_run "OpenSTA gave no worst path, see $out/sta.log"
grep -q '^path 10:' "$out/sta.log" || not_run "OpenSTA listed fewer than ten register paths"
sta_peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/sta_time.txt")

# Summarize
slack=$(sed -nE 's/^worst: slack (-?[0-9]+) ps.*/\1/p' "$out/sta.log")
reg_slack=$(sed -nE 's/^reg2reg: slack (-?[0-9]+) ps.*/\1/p' "$out/sta.log")
[ -n "$slack" ] && [ -n "$reg_slack" ] || not_run "unparsed slack in $out/sta.log"
if [ "$slack" -ge 0 ]; then
  verdict=met
else
  verdict=missed
fi
{
  echo "top: $top"
  echo "defines: ${SYNTH_DEFINES:-none}"
  echo "status: $verdict at $period ps"
  echo "cells: $cells, of which $macros are register-file macros"
  echo "area: $area um^2"
  echo "synthesis time: ${elapsed} s"
  echo "synthesis peak memory: $((peak_kb / 1024)) MiB"
  echo "timing time: ${sta_elapsed} s"
  echo "timing peak memory: $((sta_peak_kb / 1024)) MiB"
  echo "netlist check: $problems problems"
  grep -E '^(worst|reg2reg|in2reg|reg2out|in2out|tns|violating):' "$out/sta.log"
  echo
  echo "Ten worst register-to-register paths, one per start and end register"
  grep -E '^path [0-9]+:' "$out/sta.log"
  echo
  cat "$out/units.txt"
} >"$report"
cat "$report"
echo "synth-engine: $verdict, worst slack $slack ps, register paths $reg_slack ps"
[ "$verdict" = met ]
