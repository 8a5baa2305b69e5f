#!/usr/bin/env bash
# Run a four-thread top-level test on the engine netlist
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
source syn/asap7_libs.sh

# Take the test, memory limit and units of a group of dv/gate/groups.txt
group=${GATE_GROUP:-}
group_test=mt4_random group_limit=10240 group_units=""
if [ -n "$group" ]; then
  read -r group_name group_test group_limit group_units < <(awk -v name="$group" '!/^#/ && $1 == name' dv/gate/groups.txt)
fi
synth=${GATE_SYNTH:-build/syn/engine}
test=${GATE_TEST:-$group_test}
out=${GATE_OUT:-build/gate/${group:-sim}}
memory_limit=${GATE_MEMORY_LIMIT:-$group_limit}
build_limit=${GATE_LIMIT:-5400}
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

mkdir -p "$out/lib" "$out/rtl"
rm -f "$report"
[ -z "$group" ] || [ "${group_name:-}" = "$group" ] || fail "no group $group in dv/gate/groups.txt"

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
# Verilator does not read the UDP tables of the platform's flop models. The former
# ports of the inner units are split into single bits, or Verilator would see a
# loop wherever one bit of a bus feeds another.
unpack_ss_libs "$out/lib"
top=$(sed -nE 's/.*--top ([A-Za-z0-9_]+).*/\1/p' "$synth/synth.ys" | head -1)
[ -n "$top" ] || fail "no top module in $synth/synth.ys"
units=${GATE_UNITS:-${group_units:-$top}}
read_cells=""
read_blackboxes=""
for lib in "${libs[@]}"; do
  read_cells+="read_liberty -ignore_miss_func $lib"$'\n'
  read_blackboxes+="read_liberty -lib $lib"$'\n'
done

# Print the netlist module of an instance path (u_...) or of a unit module
# Every module of the netlist is named after its instance path below the top.
netlist_module() {
  awk -v unit="$1" -v suffix="\$$top.$1" '$1 == "module" {
    name = $2
    sub(/^\\/, "", name)
    sub(/\(.*/, "", name)
    if (unit ~ /^u_/) {
      if (substr(name, length(name) - length(suffix) + 1) == suffix) print name
    } else if (name == unit || index(name, unit "$") == 1) print name
  }' "$netlist"
}

gate_files=""
gate_cells=0
gate_defines=""
instances=""
start=$(date +%s)
for unit in $units; do
  module=$(netlist_module "$unit")
  [ -n "$module" ] || fail "no module of $unit in $netlist"
  [ "$(echo "$module" | wc -l)" -eq 1 ] || fail "$unit has several instances in $netlist, name one by its path"

  # Give an instance a module of its own, and a define that leaves out the checkers that probe it
  stem=$unit
  if [[ $unit == u_* ]]; then
    leaf=${unit##*.}
    stem=ysmt_gate_${leaf#u_}
    parent=$top
    [[ $unit != *.* ]] || parent=$(netlist_module "${unit%.*}")
    [ -n "$parent" ] || fail "no parent module of $unit in $netlist"
    instances+="${parent%%\$*} $leaf $stem"$'\n'
    gate_defines+="+define+YSMT_GATE_$(echo "${leaf#u_}" | tr a-z A-Z) "
  fi

  # Keep a flattened unit that is newer than the netlist
  if [ "$out/${stem}_flat.v" -nt "$netlist" ] && [ -s "$out/$stem.stat.txt" ] &&
    [ -s "$out/${stem}_time.txt" ]; then
    unit_cells=$(awk '$2 ~ /_ASAP7_75t_R$|^fakeregfile_/ {count += $1} END {print count}' "$out/$stem.stat.txt")
    echo "gate-sim: $unit has $unit_cells cells, flattened before"
    gate_cells=$((gate_cells + unit_cells))
    gate_files+="$out/${stem}_flat.v"$'\n'
    continue
  fi

  # Copy the unit's modules out of the netlist
  # Yosys had taken 5.7 GB and not yet read the whole engine netlist, so a unit is
  # read alone.
  python3 - "$netlist" "$module" "$out/${stem}_netlist.v" <<'EOT' || fail "could not copy $unit from $netlist"
import re
import sys

netlist, top, target = sys.argv[1:]
modules = {}
name = None
for line in open(netlist):
    if line.startswith("module "):
        name = line.split()[1].split("(")[0].lstrip("\\")
        modules[name] = []
    if name is not None:
        modules[name].append(line)
    if line.startswith("endmodule"):
        name = None
needed = [top]
for name in needed:
    for line in modules[name]:
        match = re.match(r"\s+\\?(\S+)\s+\S+\s*\($", line)
        if match and match.group(1) in modules and match.group(1) not in needed:
            needed.append(match.group(1))
with open(target, "w") as out:
    for name in needed:
        out.writelines(modules[name])
print(f"gate-sim: {len(needed)} modules of {len(modules)} copied")
EOT

  # Count the cells, then flatten onto the Liberty functions
  cat >"$out/${stem}_stat.ys" <<EOT
${read_blackboxes}read_verilog -lib dv/gate/ysmt_gate_regfile.v
read_verilog $out/${stem}_netlist.v
hierarchy -top \\$module
flatten
tee -o $out/$stem.stat.txt stat
EOT
  cat >"$out/$stem.ys" <<EOT
${read_cells}read_verilog -lib dv/gate/ysmt_gate_regfile.v
read_verilog $out/${stem}_netlist.v
hierarchy -check -top \\$module
flatten
splitnets
opt_clean
rename -top $stem
write_verilog -noattr $out/${stem}_flat.v
EOT
  echo "gate-sim: flattening $unit ($module) with Yosys"
  for step in "${stem}_stat" "$stem"; do
    /usr/bin/time -v -o "$out/${step}_time.txt" prlimit --as=$((memory_limit * 1024 * 1024)) \
      yosys -q -l "$out/$step.log" -s "$out/$step.ys" >/dev/null 2>&1 && continue
    step_kb=$(awk -F': ' '/Maximum resident/ {print $2}' "$out/${step}_time.txt")
    fail "Yosys could not flatten $unit (peak ${step_kb:-unknown} kB, $(head -1 "$out/${step}_time.txt")), see $out/$step.log"
  done
  unit_cells=$(awk '$2 ~ /_ASAP7_75t_R$|^fakeregfile_/ {count += $1} END {print count}' "$out/$stem.stat.txt")
  [ -n "$unit_cells" ] || fail "no cell count of $unit in $out/$stem.stat.txt"
  flatten_kb=$(awk -F': ' '/Maximum resident/ {print $2}' "$out/${stem}_time.txt")
  echo "gate-sim: $unit has $unit_cells cells, flattened in at most $((flatten_kb / 1024)) MiB"
  gate_cells=$((gate_cells + unit_cells))
  gate_files+="$out/${stem}_flat.v"$'\n'
done
flatten_time=$(($(date +%s) - start))
echo "gate-sim: flattened $gate_cells cells in $flatten_time s"
if [ "${GATE_FLATTEN_ONLY:-0}" = 1 ]; then
  echo "gate-sim: flattened only, no build"
  exit 0
fi

# Point each instance at its netlist in a copy of its parent's RTL
parents=" "
while read -r parent leaf stem; do
  [ -n "$parent" ] || continue
  [[ $parents == *" $parent "* ]] || cp "rtl/$parent.sv" "$out/rtl/$parent.sv" || fail "no RTL of $parent"
  parents+="$parent "
  python3 - "$out/rtl/$parent.sv" "$leaf" "$stem" <<'EOT' || fail "could not point $leaf of $parent at $stem"
import re
import sys

path, instance, module = sys.argv[1:]
text = open(path).read()
found = list(re.finditer(r"\bysmt_\w+(?=(\s*#\s*\([^;]*?\))?\s+" + instance + r"\s*\()", text))
if len(found) != 1:
    sys.exit(f"gate-sim: {len(found)} instances {instance} in {path}")
open(path, "w").write(text[: found[0].start()] + module + text[found[0].end() :])
EOT
done <<<"$instances"

# Replace the RTL of the units by their netlists and the macro models
# The RTL still passes its parameters to the netlists, which have them fixed.
{
  if [ "$units" = "$top" ]; then
    echo "+incdir+rtl"
    echo "rtl/ysmt_pkg.sv"
  else
    while read -r file; do
      name=$(basename "$file" .sv)
      if [[ " $units " == *" $name "* ]]; then
        continue
      elif [[ $parents == *" $name "* ]]; then
        echo "$out/rtl/$name.sv"
      else
        echo "$file"
      fi
    done <rtl/ysmt_engine.f
  fi
  echo "dv/gate/ysmt_gate_regfile.v"
  echo -n "$gate_files"
} >"$out/engine.f"

# Build and run the test from random initial values
# The netlist has no engine hierarchy, so YSMT_GATE_LEVEL leaves out the cover points
# and checkers that probe it. A flat netlist gives one huge evaluation function, which
# is split into many small ones so that the C++ compiler stays fast and small.
echo "gate-sim: building the testbench and running $test, $YSMT_JOBS jobs"
split=${GATE_SPLIT:---output-split 100000 --output-split-cfuncs 5000}
start=$(date +%s)
YSMT_BUILD=$out YSMT_FILELIST=$out/engine.f YSMT_TOP_OPT=${GATE_OPT:--O0} \
  YSMT_VERILATOR_ARGS="+define+YSMT_GATE_LEVEL $gate_defines-Wno-PINNOTFOUND $split $defines" \
  TEST_TIMEOUT=${GATE_TIMEOUT:-3600} \
  setsid /usr/bin/time -v -o "$out/run_time.txt" bash dv/scripts/run_top.sh "$test" \
  >"$out/run_top.log" 2>&1 &
session=$!

# Sum the memory of the build and test every five seconds
# Every process of the run shares its session, and the sum is checked against the limit
# because the compiler jobs run side by side.
peak_total_kb=0
stopped=""
shown=0
while kill -0 "$session" 2>/dev/null; do
  total_kb=$(ps -eo sid=,rss= | awk -v sid="$session" '$1 == sid {sum += $2} END {print sum + 0}')
  [ "$total_kb" -gt "$peak_total_kb" ] && peak_total_kb=$total_kb
  elapsed=$(($(date +%s) - start))
  if [ "$total_kb" -gt $((memory_limit * 1024)) ]; then
    stopped="the build and test took $((total_kb / 1024)) MiB, over the limit of $memory_limit MiB"
  elif [ "$elapsed" -gt "$build_limit" ]; then
    stopped="the build and test did not finish in $build_limit s"
  fi
  if [ -n "$stopped" ]; then
    for pid in $(ps -eo sid=,pid= | awk -v sid="$session" '$1 == sid {print $2}'); do
      kill "$pid" 2>/dev/null
    done
    break
  fi
  lines=$(wc -l <"$out/run_top.log")
  if [ "$lines" -gt "$shown" ]; then
    tail -n $((lines - shown)) "$out/run_top.log"
    shown=$lines
  fi
  sleep 5
done
status=0
wait "$session" || status=$?
lines=$(wc -l <"$out/run_top.log")
[ "$lines" -gt "$shown" ] && tail -n $((lines - shown)) "$out/run_top.log"
elapsed=$(($(date +%s) - start))
[ -z "$stopped" ] || fail "$stopped, see $out/run_top.log"
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/run_time.txt")
[ -n "$peak_kb" ] || fail "no peak memory in $out/run_time.txt"
[ "$status" -eq 0 ] || fail "run_top.sh failed (exit $status), see $out/run_top.log"
test_time=$(sed -nE "s/^\[run_top\] $test: PASS \(([0-9]+) s\)$/\1/p" "$out/run_top.log")
[ -n "$test_time" ] || fail "no PASS line for $test in $out/run_top.log"
cycles=$(sed -nE "s/^$test: ([0-9]+ cycles, [0-9]+ retire slots).*/\1/p" "$out/logs/$test.log" | tail -1)
[ -n "$cycles" ] || fail "no cycle count in $out/logs/$test.log"
verilator_size=$(grep -m 1 -E -- '^- Verilator: Built from' "$out/logs/build.log" | sed -E 's/^- Verilator: //')
verilator_time=$(grep -m 1 -E -- '^- Verilator: Walltime' "$out/logs/build.log" | sed -E 's/^- Verilator: //')
[ -n "$verilator_size" ] && [ -n "$verilator_time" ] || fail "no Verilator summary in $out/logs/build.log"
cpp_mb=$(du -sm --apparent-size "$out/obj" | awk '{print $1}')

# Summarize
{
  echo "group: ${group:-none}"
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
  echo "verilator: $verilator_size"
  echo "verilator: $verilator_time"
  echo "build folder: $cpp_mb MB"
  echo "peak memory, largest process: $((peak_kb / 1024)) MiB"
  echo "peak memory, all processes (sampled every 5 s): $((peak_total_kb / 1024)) MiB"
} >"$report"
cat "$report"
echo "gate-sim: PASS"
