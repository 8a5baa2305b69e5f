#!/usr/bin/env bash
# Load-store unit tests
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
build=${YSMT_LSU_BUILD:-build/lsu}
[ "$YSMT_COVERAGE" = 1 ] && build=${YSMT_LSU_BUILD:-build/coverage/lsu}
logs=$build/logs binary=$build/obj/Vysmt_lsu_tb_top limit=${TEST_TIMEOUT:-600}
jobs=$((YSMT_JOBS > 8 ? 8 : YSMT_JOBS))
started=$SECONDS
log() { echo "[lsu] $*"; }
mkdir -p "$logs"

# Read the test list, the known failures and the tests named
names=() args=() selected=()
declare -A known=()
while read -r name rest; do
  [ -n "$name" ] && names+=("$name") && args+=("$rest")
done < <(sed 's/#.*//' dv/lsu/tests.list)
while read -r name reason; do
  [ -z "$name" ] && continue
  [ -n "$reason" ] || { log "ERROR: known failure $name has no reason" && exit 1; }
  known[$name]=$reason
done < <(sed 's/#.*//' dv/lsu/known_failures.list)
[ $# -gt 0 ] || selected=("${!names[@]}")
for wanted in "$@"; do
  count=${#selected[@]}
  for i in "${!names[@]}"; do
    [ "${names[$i]}" != "$wanted" ] || selected+=("$i")
  done
  [ ${#selected[@]} -gt "$count" ] || { log "ERROR: no test $wanted in dv/lsu/tests.list" && exit 1; }
done
log "${#selected[@]} tests selected, $jobs jobs, build folder $build"

# Build the testbench once
sources="$(grep -E '\.sv$' rtl/lsu/ysmt_lsu.f) $(ls dv/lsu/tb/*.sv dv/lsu/tb/*.svh)"
build_ok=0
if [ -x "$binary" ] && [ -z "$(find rtl/lsu/ysmt_lsu.f $sources rtl/ysmt_assert.svh -newer "$binary" 2>&1)" ]; then
  log "testbench in $build/obj is up to date"
  build_ok=1
else
  log "building the testbench into $build/obj with $jobs jobs"
  # shellcheck disable=SC2086
  verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
    --build-jobs "$jobs" --verilate-jobs "$jobs" --top-module ysmt_lsu_tb_top -Mdir "$build/obj" \
    ${YSMT_VERILATOR_ARGS:-} $YSMT_COVERAGE_FLAGS +incdir+rtl +incdir+dv/lsu/tb -f rtl/lsu/ysmt_lsu.f \
    dv/lsu/tb/ysmt_lsu_tb_pkg.sv dv/lsu/tb/ysmt_lsu_tb_top.sv >"$logs/build.log" 2>&1 && build_ok=1
  [ $build_ok -eq 1 ] || { rm -f "$binary"; log "ERROR: testbench build failed, see $logs/build.log"; }
  grep -m 10 "%Error" "$logs/build.log" | sed 's/^/[lsu]   /'
fi

# Run one test and leave its verdict in NAME.result
run_test() {
  local name=${names[$1]} begin=$SECONDS status
  if [ $build_ok -ne 1 ]; then
    echo "FAIL testbench did not build"
  else
    [ "$YSMT_COVERAGE" != 1 ] || rm -f "$YSMT_COVERAGE_DATA/lsu_$name.dat"
    # shellcheck disable=SC2086
    timeout "$limit" "$binary" +test="$name" ${args[$1]} ${YSMT_RUN_ARGS:-} $(coverage_file "lsu_$name") \
      >"$logs/$name.log" 2>&1
    status=$?
    if [ $status -eq 0 ] && ! coverage_written "lsu_$name" >>"$logs/$name.log"; then
      echo "FAIL coverage data missing"
    elif [ $status -eq 0 ] && grep -q "^PASS $name\$" "$logs/$name.log"; then
      echo "PASS $((SECONDS - begin)) s"
    elif [ $status -eq 124 ]; then
      echo "FAIL timed out after $limit s"
    else
      echo "FAIL $(grep -m 1 -E "^ERROR|^FAIL|%Error|Assertion|watchdog" "$logs/$name.log" || echo "exit $status, no verdict")"
    fi
  fi >"$logs/$name.verdict"
  mv "$logs/$name.verdict" "$logs/$name.result"
}

# Report ended tests in list order
passed=0 failed=0 known_failed=0 next=0
report() {
  local name verdict
  while [ $next -lt ${#selected[@]} ]; do
    name=${names[${selected[$next]}]}
    [ "${1:-}" = all ] || [ -f "$logs/$name.result" ] || return
    verdict=$(cat "$logs/$name.result" 2>/dev/null || echo "FAIL no verdict")
    if [[ $verdict == PASS* ]]; then
      log "$name: PASS (${verdict#PASS }${known[$name]:+, listed as a known failure, it now passes})"
      passed=$((passed + 1))
    elif [ -n "${known[$name]:-}" ]; then
      log "$name: FAIL, known issue (${known[$name]}): ${verdict#FAIL }"
      known_failed=$((known_failed + 1))
    else
      log "$name: FAIL: ${verdict#FAIL }"
      failed=$((failed + 1))
    fi
    next=$((next + 1))
  done
}

# Run the tests, a few at a time
for i in "${selected[@]}"; do
  rm -f "$logs/${names[$i]}.result"
done
for i in "${selected[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  log "${names[$i]}: running ${args[$i]}"
  run_test "$i" &
  report
done
wait
report all
log "run time $((SECONDS - started)) s"
[ $known_failed -eq 0 ] || log "$known_failed known issues"
echo "$passed passed, $((failed + known_failed)) failed"
[ $failed -eq 0 ]
