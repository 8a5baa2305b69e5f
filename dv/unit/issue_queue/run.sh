#!/bin/sh
# Build and run the issue queue unit test and the cluster test
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/issue_queue}
threads=${YSMT_NUM_THREADS:-4}
jobs=${JOBS:-2}
rtl="$root/rtl/ysmt_pkg.sv $root/rtl/ysmt_select.sv $root/rtl/ysmt_issue_queue.sv"
cluster="$root/rtl/ysmt_replay.sv $root/rtl/ysmt_wakeup.sv $root/rtl/ysmt_issue_stage.sv $root/rtl/ysmt_schedule.sv"
mkdir -p "$build"
total_passed=0
total_failed=0

# Build one testbench, run it and add up its result line
run_test() {
  name=$1
  top=$2
  shift 2
  dir=$build/${name}_t${threads}
  echo "building $name with $threads threads"
  if ! verilator --binary --timing --timescale 1ns/1ps --assert -j "$jobs" -Wno-fatal -Wno-lint \
    -Wno-style -I"$root/rtl" +define+YSMT_NUM_THREADS=$threads --top-module "$top" \
    --Mdir "$dir" -o tb "$@" > "$dir.build.log" 2>&1; then
    echo "$name: build failed, see $dir.build.log"
    total_failed=$((total_failed + 1))
    return
  fi
  "$dir/tb" | tee "$dir.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name: run ended without a result"
    total_failed=$((total_failed + 1))
    return
  fi
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
}

run_test issue_queue tb_issue_queue $rtl "$root/dv/unit/issue_queue/tb_issue_queue.sv"
run_test schedule tb_schedule $rtl $cluster "$root/dv/unit/issue_queue/tb_schedule.sv"

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
