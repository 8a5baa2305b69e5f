#!/usr/bin/env bash
# Synthesis and timing of one unit, of the engine or of the load-store unit
set -euo pipefail
cd "$(dirname "$0")/.."
source syn/asap7_libs.sh
unit=${1:-} period=3125 sdc=syn/constraints.sdc keep=
files=$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ')
case $unit in
  "") top=${SYNTH_TOP:-ysmt_engine} config="defines ${SYNTH_DEFINES:-none}" ;;
  ysmt_issue_queue) top=ysmt_syn_iq0_loop config="IQ0, 24 entries, ALU0 and ALU/BR, ALU buses fed back from its own grants" ;;
  ysmt_free_list) top=$unit config="integer class (module defaults)" ;;
  ysmt_dispatch | ysmt_rob_commit | ysmt_recovery) top=$unit config="default parameters" ;;
  lsu)
    top=ysmt_lsu config="default parameters, budgets of syn/lsu/constraints.sdc" sdc=syn/lsu/constraints.sdc
    files=$(grep -v '^+incdir' rtl/lsu/ysmt_lsu.f | tr '\n' ' ')
    ;;
  *) echo "usage: syn/synth.sh [ysmt_issue_queue|ysmt_dispatch|ysmt_free_list|ysmt_rob_commit|ysmt_recovery|lsu]" && exit 1 ;;
esac

# Keep the hierarchy of the engine and place its large arrays in register-file
# macros, and flatten a unit. Flatten the LSU too, but keep the outputs of its
# units as nets, so that no logic is merged across a unit boundary and the path
# list can name the units.
if [ -z "$unit" ]; then
  out=build/syn/engine limit=${SYNTH_ENGINE_LIMIT:-10800} flatten=
  [ "$top" = ysmt_engine ] || out=build/syn/engine_$top
  read_slang="read_slang --keep-hierarchy -D SYNTHESIS -D YSMT_RAM_MACROS${SYNTH_DEFINES:+$(printf ' -D %s' $SYNTH_DEFINES)}"
  macros="fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"
elif [ "$unit" = lsu ]; then
  out=build/syn/lsu limit=${SYNTH_LSU_LIMIT:-3600} flatten=-flatten macros= keep="setattr -set keep 1 w:u_*_o"
  read_slang="read_slang -D SYNTHESIS"
else
  out=build/syn/$unit limit=${SYNTH_LIMIT:-900} flatten=-flatten macros= files+=" syn/ysmt_syn_iq0_loop.sv"
  read_slang="read_slang -D SYNTHESIS"
fi
out=${SYNTH_OUT:-$out} name=${unit:-$top}

# Time the netlist of an earlier run again without synthesizing it
# SYNTH_RETIME=1 keeps the folder and its netlist and repeats only the timing, so a
# netlist can be timed with new constraints.
retime=${SYNTH_RETIME:-0}
if [ "$retime" = 1 ]; then
  [ -f "$out/netlist.v" ] && [ -f "$out/stat.json" ] && [ -f "$out/check.txt" ] || {
    echo "synth: $name: NOT RUN: no netlist to time again in $out"
    exit 1
  }
  synth_summary=$(sed -n 's/^synthesis time: \(.*\) (earlier run, netlist timed again)$/\1/p; t; s/^synthesis time: //p' \
    "$out/report.txt" 2>/dev/null || true)
  rm -rf "$out/lib" "$out"/sta_* "$out"/sta.* "$out"/*_path*.txt "$out/worst_paths.txt" "$out/report.txt"
else
  rm -rf "$out"
fi
mkdir -p "$out/lib/FF"

# Record a run that could not be measured
not_run() {
  echo "synth: $name: NOT RUN: $1"
  printf 'top: %s\nconfig: %s\nstatus: not run\nreason: %s\n' "$top" "$config" "$1" >"$out/report.txt"
  exit 1
}

# Check the tools, unpack the libraries of both corners and collect the macros,
# whose single corner is used for every corner
for tool in yosys sta timeout python3 /usr/bin/time; do
  command -v "$tool" >/dev/null || not_run "$tool is not installed"
done
[ -n "${FLOW_HOME:-}" ] || not_run "FLOW_HOME is not set"
echo "synth: $name: unpacking ASAP7 RVT SS and FF libraries"
unpack_libs FF "$out/lib/FF"
ff_libs=("${libs[@]}")
unpack_libs SS "$out/lib"
macro_libs=()
for macro in $macros; do
  macro_libs+=("$FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib")
  [ -f "${macro_libs[-1]}" ] || not_run "missing macro library $macro"
  [ -f "$FLOW_HOME/platforms/asap7/lef/$macro.lef" ] || not_run "missing macro LEF $macro"
done
liberty="${libs[*]/#/-liberty } ${macro_libs[*]/#/-liberty }"

# Synthesize without the platform's don't-use cells, reading the cell views
# before the check so that it sees the pin directions
if [ "$retime" != 1 ]; then
  dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"
  cat >"$out/synth.ys" <<EOF
$(for lib in "${macro_libs[@]}"; do echo "read_liberty -lib $lib"; done)
$read_slang -I rtl --top $top $files
hierarchy -check -top $top
$keep
synth -top $top $flatten
rename -wire
dfflibmap -liberty $seq_lib $dont_use
opt
setundef -zero
abc -D $period -constr $out/abc.constr ${libs[*]/#/-liberty } $dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
$(for lib in "${libs[@]}"; do echo "read_liberty -lib $lib"; done)
tee -o $out/check.txt check
tee -o $out/stat.txt stat -top $top $liberty
tee -q -o $out/stat.json stat -json -top $top $liberty
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOF
  echo "synth: $name: synthesizing $top ($config), limit $limit s"
  begin=$SECONDS status=0
  timeout "$limit" /usr/bin/time -v -o "$out/yosys_time.txt" yosys -q -l "$out/yosys.log" -s "$out/synth.ys" \
    >/dev/null 2>&1 || status=$?
  synth_time=$((SECONDS - begin))
  [ "$status" -ne 124 ] || not_run "synthesis did not finish in $((limit / 60)) minutes"
  [ "$status" -eq 0 ] || not_run "Yosys failed (exit $status), see $out/yosys.log"
  echo "synth: $name: synthesis done in $synth_time s"
  synth_summary="$synth_time s, peak memory $(awk '/Maximum resident/ {print int($NF / 1024)}' \
    "$out/yosys_time.txt") MiB"
else
  echo "synth: $name: timing the netlist of $out again, synthesis skipped"
  synth_summary="${synth_summary:-not known} (earlier run, netlist timed again)"
fi
problems=$(awk '/Found and reported/ {print $4; exit}' "$out/check.txt")
[ -n "$problems" ] || not_run "no result from the Yosys netlist check"

# Sum the cells, area, flops and macros of the whole design
python3 -c '
import json, sys
design = json.load(open(sys.argv[1]))["design"]
types = design["num_cells_by_type"]
flops = sum(n for t, n in types.items() if t.startswith(("DFF", "ASYNC_DFF")))
macros = sum(n for t, n in types.items() if t.startswith("fakeregfile"))
print("total cells %d\ntotal area %.1f\ntotal flops %d\ntotal macros %d" % (design["num_cells"], design["area"], flops, macros))
' "$out/stat.json" >"$out/units.txt" || not_run "could not read the Yosys statistics"

# Write the timing script of one corner
# Both corners give the worst setup path, the hold paths of each kind and the
# recovery and removal checks of the reset. The slow corner also gives the setup
# paths of each kind, the ready-to-ready loop of the queue harness, the failing
# endpoints among the 5,000 worst register endpoints and the path lists.
write_sta() {
  local corner=$1 corner_libs=$2
  cat <<EOF
foreach lib {$corner_libs ${macro_libs[*]}} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $top
read_sdc $sdc
set clock_group [get_full_name [get_clocks clk_i]]
set groups [sta::path_group_names]
proc path_line {label delay group args} {
  if {[lsearch -exact \$::groups \$group] < 0} { puts "\$label: none"; return }
  set path [lindex [find_timing_paths -path_delay \$delay -path_group \$group -group_path_count 1 -sort_by_slack {*}\$args] 0]
  if {\$path eq ""} { puts "\$label: none"; return }
  puts [format "%s: slack %.0f ps, arrival %.0f ps, from %s to %s" \$label [get_property \$path slack] \\
    [get_property [lindex [get_property \$path points] end] arrival] \\
    [get_full_name [get_property \$path startpoint]] [get_full_name [get_property \$path endpoint]]]
}
proc violating_line {label delay args} {
  set ends [find_timing_paths -path_delay \$delay -path_group \$::clock_group -group_path_count 5000 \\
    -endpoint_path_count 1 {*}\$args]
  set violating 0
  foreach path \$ends { if {[get_property \$path slack] < 0} { incr violating } }
  puts "\$label: \$violating of [llength \$ends] endpoints listed"
}
set clocks [all_registers -clock_pins]
set data [all_registers -data_pins]
set ready [get_cells -quiet {u_queue.ready?_q*}]

# Check the setup paths
path_line "setup worst" max \$clock_group
if {"$corner" eq "SS"} {
  path_line "setup reg2reg" max \$clock_group -from \$clocks -to \$data
  path_line "setup in2reg" max \$clock_group -from [all_inputs] -to \$data
  path_line "setup reg2out" max \$clock_group -from \$clocks -to [all_outputs]
  path_line "setup in2out" max \$clock_group -from [all_inputs] -to [all_outputs]
  if {[llength \$ready] > 0} { path_line "setup loop" max \$clock_group -from \$ready -to \$ready }
  puts "setup tns: [format %.0f [total_negative_slack -max]] ps"
  violating_line "setup violating" max -from \$clocks -to \$data
  report_checks -path_delay max -path_group \$clock_group -digits 1 -fields {fanout} > $out/worst_path.txt
  report_checks -path_delay max -digits 1 -fields {fanout} -from \$clocks -to \$data > $out/reg2reg_path.txt
  if {[llength \$ready] > 0} { report_checks -path_delay max -digits 1 -from \$ready -to \$ready > $out/loop_path.txt }
}

# Check the hold paths
path_line "hold worst" min \$clock_group
path_line "hold reg2reg" min \$clock_group -from \$clocks -to \$data
path_line "hold in2reg" min \$clock_group -from [all_inputs] -to \$data
path_line "hold reg2out" min \$clock_group -from \$clocks -to [all_outputs]
path_line "hold in2out" min \$clock_group -from [all_inputs] -to [all_outputs]
violating_line "hold violating" min
report_checks -path_delay min -path_group \$clock_group -digits 1 -fields {fanout} > $out/hold_path_$corner.txt

# Check the reset release
path_line recovery max asynchronous
path_line removal min asynchronous
if {[lsearch -exact \$groups asynchronous] >= 0} {
  report_checks -path_delay min_max -path_group asynchronous -digits 1 -fields {fanout} > $out/reset_path_$corner.txt
}
EOF
  [ "$corner" = SS ] || return 0
  cat <<EOF

# List the 20 worst setup endpoints of each kind with the unit instances that their
# paths pass, and name the unit that drives an output port from the assign of
# its kept output
set driver [dict create]
set netlist [open $out/netlist.v]
while {[gets \$netlist line] >= 0} {
  if {[regexp {^ *assign \\\\(u_[A-Za-z0-9_]+)[.][^ ]+ += ([A-Za-z0-9_]+(\\[[0-9]+\\])?);} \$line -> unit port]} {
    dict set driver \$port \$unit
  }
}
close \$netlist
set listing [open $out/worst_paths.txt w]
proc list_paths {label args} {
  puts \$::listing "\$label"
  foreach path [find_timing_paths -path_delay max -path_group \$::clock_group -group_path_count 20 \\
    -endpoint_path_count 1 -sort_by_slack {*}\$args] {
    set units {}
    foreach point [get_property \$path points] {
      set pin [get_property \$point pin]
      set names [list [get_full_name \$pin]]
      # A port of the top has no net object
      foreach net [get_nets -quiet -of_objects \$pin] { if {\$net ne "NULL"} { lappend names [get_full_name \$net] } }
      foreach name \$names {
        if {[regexp {^\\\\?(u_[A-Za-z0-9_]+)[.]} \$name -> unit] && \$unit ne [lindex \$units end]} { lappend units \$unit }
      }
    }
    set end [get_full_name [get_property \$path endpoint]]
    if {[dict exists \$::driver \$end] && [dict get \$::driver \$end] ne [lindex \$units end]} {
      lappend units [dict get \$::driver \$end]
    }
    puts \$::listing [format "  %.0f ps  %s  %s  %s" [get_property \$path slack] \\
      [get_full_name [get_property \$path startpoint]] \$end [join \$units ", "]]
  }
}
list_paths reg2reg -from \$clocks -to \$data
list_paths in2reg -from [all_inputs] -to \$data
list_paths reg2out -from \$clocks -to [all_outputs]
list_paths in2out -from [all_inputs] -to [all_outputs]
close \$listing
EOF
}
write_sta SS "${libs[*]}" >"$out/sta_SS.tcl"
write_sta FF "${ff_libs[*]}" >"$out/sta_FF.tcl"

# Time both corners side by side
# Each OpenSTA run holds one corner, so the two take about as long as one but need
# twice the memory.
echo "synth: $name: timing with OpenSTA at $period ps, SS and FF corners"
begin=$SECONDS
pids=()
for corner in SS FF; do
  (
    status=0
    timeout "$limit" /usr/bin/time -v -o "$out/sta_time_$corner.txt" \
      sta -no_init -no_splash -exit "$out/sta_$corner.tcl" >"$out/sta_$corner.log" 2>&1 || status=$?
    echo "$status" >"$out/sta_status_$corner.txt"
    echo "synth: $name: $corner timing ended after $((SECONDS - begin)) s with exit $status"
  ) &
  pids+=($!)
done
wait "${pids[@]}"
timing_time=$((SECONDS - begin))

# Check that both corners ran and gave every figure
for corner in SS FF; do
  status=$(cat "$out/sta_status_$corner.txt" 2>/dev/null || echo missing)
  [ "$status" != 124 ] || not_run "$corner timing did not finish in $((limit / 60)) minutes"
  [ "$status" = 0 ] || not_run "OpenSTA failed at $corner (exit $status), see $out/sta_$corner.log"
  ! grep -qE '^Error' "$out/sta_$corner.log" || not_run "OpenSTA error at $corner, see $out/sta_$corner.log"
  figures="setup worst|hold worst|hold reg2reg|hold in2reg|hold reg2out|hold in2out|recovery|removal"
  [ "$corner" = FF ] || figures+="|setup reg2reg|setup in2reg|setup reg2out|setup in2out"
  while IFS= read -r figure; do
    grep -qE "^$figure: slack -?[0-9]+ ps" "$out/sta_$corner.log" ||
      not_run "no $figure slack at $corner in $out/sta_$corner.log"
  done < <(tr '|' '\n' <<<"$figures")
  grep -qE '^hold violating: [0-9]+ of' "$out/sta_$corner.log" || not_run "no hold summary at $corner in $out/sta_$corner.log"
  [ "$corner" = FF ] || { grep -qE '^setup tns: -?[0-9]+ ps$' "$out/sta_$corner.log" &&
    grep -qE '^setup violating: [0-9]+ of' "$out/sta_$corner.log"; } ||
    not_run "no setup summary at $corner in $out/sta_$corner.log"
done

# Judge every slack of both corners but removal at SS
# The reset has no buffer tree before placement and its earliest release is that of
# a fast-corner flop, so removal at the slow corner compares a fast release with a
# slow flop. It is reported and not judged. The layout times it with its reset tree.
verdict=met
for corner in SS FF; do
  skip='^$'
  [ "$corner" = FF ] || skip='^removal:'
  while read -r value; do
    [ "$value" -ge 0 ] || verdict=missed
  done < <(grep -v "$skip" "$out/sta_$corner.log" | sed -nE 's/^[a-z0-9 ]+: slack (-?[0-9]+) ps.*/\1/p')
done
slack=$(sed -nE 's/^setup worst: slack (-?[0-9]+) ps.*/\1/p' "$out/sta_SS.log")
hold=$(sed -nE 's/^hold worst: slack (-?[0-9]+) ps.*/\1/p' "$out/sta_FF.log")

# Write the report
memory() { awk '/Maximum resident/ {print int($NF / 1024)}' "$1"; }
{
  printf 'top: %s\nconfig: %s\nstatus: %s at %s ps, SS and FF corners\n' "$top" "$config" "$verdict" "$period"
  echo "synthesis time: $synth_summary"
  echo "timing time: $timing_time s for both corners side by side, peak memory $(memory "$out/sta_time_SS.txt") MiB" \
    "at SS and $(memory "$out/sta_time_FF.txt") MiB at FF"
  echo "netlist check: $problems problems"
  for corner in SS FF; do
    grep -E '^(setup|hold|recovery|removal)[a-z0-9 ]*:' "$out/sta_$corner.log" | sed "s/^/$corner /"
  done | sed 's/^SS removal:/SS removal, not judged:/'
  cat "$out/units.txt"
} >"$out/report.txt"
cat "$out/report.txt"
echo "synth: $name: $verdict, worst setup slack $slack ps at SS, worst hold slack $hold ps at FF"
[ "$verdict" = met ]
