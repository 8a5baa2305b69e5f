#!/usr/bin/env bash
# Synthesize and time one unit
set -euo pipefail
cd "$(dirname "$0")/.."
source syn/asap7_libs.sh

unit=${1:-}
synth_limit=${SYNTH_LIMIT:-900}
period=3125

# Choose the top and configuration of the unit
case "$unit" in
  ysmt_issue_queue)
    top=ysmt_syn_iq0_loop
    config="IQ0, 24 entries, ALU0 and ALU/BR, ALU buses fed back from its own grants"
    ;;
  ysmt_dispatch)
    top=ysmt_dispatch
    config="default parameters"
    ;;
  ysmt_free_list)
    top=ysmt_free_list
    config="integer class (module defaults)"
    ;;
  ysmt_rob_commit)
    top=ysmt_rob_commit
    config="default parameters"
    ;;
  ysmt_recovery)
    top=ysmt_recovery
    config="default parameters"
    ;;
  *)
    echo "usage: syn/synth_unit.sh ysmt_issue_queue|ysmt_dispatch|ysmt_free_list|ysmt_rob_commit|ysmt_recovery" >&2
    exit 1
    ;;
esac

out=build/syn/$unit
report=$out/report.txt
row=$out/row.txt
rm -rf "$out"
mkdir -p "$out/lib"

# Record a unit that could not be measured
not_run() {
  echo "synth: $unit NOT RUN: $1"
  {
    echo "unit: $unit"
    echo "config: $config"
    echo "status: not run"
    echo "reason: $1"
  } >"$report"
  echo "$unit|not run|not run|$1" >"$row"
  exit 1
}

# Check the tools and the PDK
for tool in yosys sta timeout; do
  command -v "$tool" >/dev/null || not_run "$tool is not installed"
done
[ -n "${FLOW_HOME:-}" ] || not_run "FLOW_HOME is not set"

# Unpack the RVT slow-corner libraries
echo "synth: $unit: unpacking ASAP7 RVT SS libraries"
unpack_ss_libs "$out/lib"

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
read_cells=""
for lib in "${libs[@]}"; do
  read_cells+="read_liberty -lib $lib"$'\n'
done
files="$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ') syn/ysmt_syn_iq0_loop.sv"

cat >"$out/abc.constr" <<EOF
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
EOF

# Write the synthesis script
# Flops are named after their registers before mapping, so the timing step can find
# the ready bits of the queue. The cell views are read before the check so that it
# sees the pin directions.
cat >"$out/synth.ys" <<EOF
read_slang -D SYNTHESIS -I rtl --top $top $files
hierarchy -check -top $top
synth -top $top -flatten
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
tee -o $out/stat.txt stat $lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOF

# Synthesize
echo "synth: $unit: synthesizing $top ($config), limit ${synth_limit} s"
start=$(date +%s)
status=0
timeout "$synth_limit" yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
if [ "$status" -eq 124 ]; then
  not_run "synthesis did not finish in $((synth_limit / 60)) minutes"
elif [ "$status" -ne 0 ]; then
  not_run "Yosys failed (exit $status), see $out/yosys.log"
fi
echo "synth: $unit: synthesis done in ${elapsed} s"
cells=$(awk '/cells$/ && $1 ~ /^[0-9]+$/ {print $1; exit}' "$out/stat.txt")
area=$(awk '/Chip area/ {print $NF; exit}' "$out/stat.txt")
[ -n "$cells" ] || not_run "no cell count in the Yosys statistics"
problems=$(awk '/Found and reported/ {print $4; exit}' "$out/check.txt")
[ -n "$problems" ] || not_run "no result from the Yosys netlist check"

# Write the timing script
# The loop check applies to the queue harness only: from any ready flop to any ready flop.
cat >"$out/sta.tcl" <<EOF
foreach lib {${libs[*]}} {
  read_liberty \$lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraints.sdc

proc path_line {label path_ends} {
  if {[llength \$path_ends] == 0} {
    puts "\$label: none"
    return
  }
  set path_end [lindex \$path_ends 0]
  set slack [get_property \$path_end slack]
  set start [get_full_name [get_property \$path_end startpoint]]
  set end [get_full_name [get_property \$path_end endpoint]]
  set arrival [get_property [lindex [get_property \$path_end points] end] arrival]
  puts [format "%s: slack %.0f ps, arrival %.0f ps, from %s to %s" \$label \$slack \$arrival \
    \$start \$end]
}

set registers [all_registers]
path_line worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
path_line reg2reg [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \\
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
path_line in2reg [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \\
  -from [all_inputs] -to [all_registers -data_pins]]
path_line reg2out [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \\
  -from [all_registers -clock_pins] -to [all_outputs]]
path_line in2out [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \\
  -from [all_inputs] -to [all_outputs]]
set ready [get_cells -quiet {u_queue.ready?_q*}]
if {[llength \$ready] > 0} {
  path_line loop [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \\
    -from \$ready -to \$ready]
  report_checks -path_delay max -from \$ready -to \$ready -digits 1 -fields {fanout} \\
    > $out/loop_path.txt
}
report_checks -path_delay max -digits 1 -fields {fanout} > $out/worst_path.txt
report_checks -path_delay max -digits 1 -fields {fanout} \\
  -from [all_registers -clock_pins] -to [all_registers -data_pins] > $out/reg2reg_path.txt
puts "tns: [format %.0f [total_negative_slack -max]] ps"
check_setup -verbose > $out/check_setup.txt
EOF

# Time the netlist
echo "synth: $unit: timing with OpenSTA at $period ps"
status=0
timeout "$synth_limit" sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1 ||
  status=$?
[ "$status" -eq 0 ] || not_run "OpenSTA failed (exit $status), see $out/sta.log"
grep -q '^worst: slack' "$out/sta.log" || not_run "OpenSTA gave no worst path, see $out/sta.log"

# Summarize
worst=$(grep '^worst:' "$out/sta.log")
slack=$(sed -E 's/^worst: slack (-?[0-9]+) ps.*/\1/' <<<"$worst")
from=$(sed -E 's/.*, from (.*) to .*$/\1/' <<<"$worst")
to=$(sed -E 's/.*, from .* to (.*)$/\1/' <<<"$worst")
if [ "$slack" -ge 0 ]; then
  verdict=met
else
  verdict=missed
fi
{
  echo "unit: $unit"
  echo "top: $top"
  echo "config: $config"
  echo "status: $verdict at $period ps"
  echo "cells: $cells"
  echo "area: $area um^2"
  echo "synthesis time: ${elapsed} s"
  echo "netlist check: $problems problems"
  grep -E '^(worst|reg2reg|in2reg|reg2out|in2out|loop|tns):' "$out/sta.log"
} >"$report"
echo "$unit|$cells|$slack|$from -> $to" >"$row"
cat "$report"
echo "synth: $unit: $verdict, worst slack $slack ps"
