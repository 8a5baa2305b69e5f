#!/usr/bin/env bash
# Build and run the issue queue unit test and the cluster test
set -uo pipefail
cd "$(dirname "$0")/../../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

build=${BUILD_DIR:-build/unit/issue_queue}
threads=${YSMT_NUM_THREADS:-4}
jobs=${JOBS:-$(((YSMT_JOBS + 1) / 2))}
rtl="rtl/ysmt_pkg.sv rtl/ysmt_select.sv rtl/ysmt_issue_queue.sv"
cluster="rtl/ysmt_replay.sv rtl/ysmt_wakeup.sv rtl/ysmt_issue_stage.sv rtl/ysmt_schedule.sv"
mkdir -p "$build"
total_passed=0
total_failed=0

# Build one testbench
build_test() {
  local name=$1 top=$2
  shift 2
  # shellcheck disable=SC2086
  verilator --binary --timing --timescale 1ns/1ps --assert -j "$jobs" -Wno-fatal -Wno-lint \
    -Wno-style -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS -Irtl \
    +define+YSMT_NUM_THREADS="$threads" --top-module "$top" \
    --Mdir "$build/${name}_t${threads}" -o tb "$@" >"$build/${name}_t${threads}.build.log" 2>&1
}

# Run one testbench and add up its result line
run_test() {
  local name=$1 dir=$build/${name}_t${threads} line
  "$dir/tb" $(coverage_file "unit_${name}_t${threads}") | tee "$dir.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name: run ended without a result"
    total_failed=$((total_failed + 1))
    return
  fi
  if ! coverage_written "unit_${name}_t${threads}"; then
    total_failed=$((total_failed + 1))
    return
  fi
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
}

# Take the testbenches of YSMT_UNIT_PARTS only
benches=(issue_queue schedule)
if [ -n "${YSMT_UNIT_PARTS:-}" ]; then
  read -r -a benches <<<"$YSMT_UNIT_PARTS"
fi

# Build the testbenches side by side
declare -A builds
for name in "${benches[@]}"; do
  echo "building $name with $threads threads"
  case $name in
    issue_queue)
      # shellcheck disable=SC2086
      build_test issue_queue tb_issue_queue $rtl dv/unit/issue_queue/tb_issue_queue.sv &
      ;;
    schedule)
      # shellcheck disable=SC2086
      build_test schedule tb_schedule $rtl $cluster dv/unit/issue_queue/tb_schedule.sv &
      ;;
    *)
      echo "issue_queue: unknown part $name"
      exit 1
      ;;
  esac
  builds[$name]=$!
done

# Run each testbench once its build has ended
for name in "${benches[@]}"; do
  if ! wait "${builds[$name]}"; then
    echo "$name: build failed, see $build/${name}_t${threads}.build.log"
    total_failed=$((total_failed + 1))
    continue
  fi
  run_test "$name"
done

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
