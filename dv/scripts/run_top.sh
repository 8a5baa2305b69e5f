#!/usr/bin/env bash
# Build the engine testbench and run the top-level tests
#
# Usage: dv/scripts/run_top.sh [TEST ...]
# Without names every test of dv/tests/tests.list runs.
# YSMT_BUILD sets the build folder (build/top), YSMT_JOBS the parallel build
# and test jobs (nproc, at most 8), TEST_TIMEOUT the limit of one test in seconds.
# The gate-level run replaces the engine with YSMT_FILELIST and adds its
# Verilator options (YSMT_VERILATOR_ARGS, YSMT_TOP_OPT) and run options
# (YSMT_RUN_ARGS).
# YSMT_COVERAGE=1 builds with coverage into build/coverage/top and writes one
# coverage data file per test.
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

BUILD=${YSMT_BUILD:-build/top}
[ "$YSMT_COVERAGE" = 1 ] && BUILD=${YSMT_BUILD:-build/coverage/top}
OBJ=$BUILD/obj
PROGRAMS=$BUILD/programs
LOGS=$BUILD/logs
LIST=dv/tests/tests.list
KNOWN=dv/tests/known_failures.list
FILELIST=${YSMT_FILELIST:-rtl/ysmt_engine.f}
VERILATOR_ARGS=${YSMT_VERILATOR_ARGS:-}
TOP_OPT=${YSMT_TOP_OPT:--O2}
RUN_ARGS=${YSMT_RUN_ARGS:-}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}

JOBS=$YSMT_JOBS
[ "$JOBS" -gt 8 ] && JOBS=8

log() { echo "[run_top] $*"; }

mkdir -p "$BUILD" "$PROGRAMS" "$LOGS"
started=$SECONDS

# Read the test list
declare -a names programs args
while read -r line; do
  line=${line%%#*}
  read -r name program rest <<<"$line"
  [ -z "${name:-}" ] && continue
  names+=("$name")
  programs+=("${program:-}")
  args+=("${rest:-}")
done <"$LIST"

declare -A known
if [ -f "$KNOWN" ]; then
  while read -r line; do
    line=${line%%#*}
    read -r name reason <<<"$line"
    [ -n "${name:-}" ] && known[$name]=${reason:-listed}
  done <"$KNOWN"
fi

# Select the tests named on the command line
declare -a selected
if [ $# -eq 0 ]; then
  selected=("${!names[@]}")
else
  for wanted in "$@"; do
    found=0
    for i in "${!names[@]}"; do
      if [ "${names[$i]}" = "$wanted" ]; then
        selected+=("$i")
        found=1
      fi
    done
    if [ $found -eq 0 ]; then
      log "ERROR: no test $wanted in $LIST"
      exit 1
    fi
  done
fi
log "${#selected[@]} tests selected, $JOBS jobs, build folder $BUILD"

# Split a program field into THREAD:PROGRAM pairs. A field without tT= runs on thread 0
thread_programs() {
  local field=$1 item
  IFS='|' read -ra items <<<"$(sed -E 's/,(t[0-9]+=)/|\1/g' <<<"$field")"
  for item in "${items[@]}"; do
    if [[ $item =~ ^t([0-9]+)=(.+)$ ]]; then
      echo "${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
    else
      echo "0 $item"
    fi
  done
}

# Map a program to its stem and its build-list line. The kinds field dense selects the
# load-dependent mix of the generator
program_stem() {
  local field=$1
  if [[ $field == random:* ]]; then
    IFS=: read -r _ seed length only <<<"$field"
    local stem="rand_s${seed}_l${length:-300}"
    [ -n "${only:-}" ] && stem="${stem}_${only//,/_}"
    echo "$stem"
  else
    echo "$field"
  fi
}

program_line() {
  local field=$1 thread=$2
  if [[ $field == random:* ]]; then
    IFS=: read -r _ seed length only <<<"$field"
    local line
    line="$(program_stem "$field") $thread --seed $seed --length ${length:-300}"
    if [ "${only:-}" = dense ]; then
      line="$line --dense"
    elif [ -n "${only:-}" ]; then
      line="$line --only $only"
    fi
    echo "$line"
  else
    echo "$field $thread"
  fi
}

# Case that a program is built from, itself unless dv/tests/cases/variants.list names another
case_of() {
  local found
  found=$(awk -v name="$1" '$1 == name {print $2}' dv/tests/cases/variants.list 2>/dev/null)
  echo "${found:-$1}"
}

# Skip a program whose image and log are newer than its sources
program_fresh() {
  local field=$1 stem=$2
  local hex=$PROGRAMS/$stem.hex commit=$PROGRAMS/$stem.commit source
  [ -f "$hex" ] && [ -f "$commit" ] || return 1
  for source in dv/scripts/build_program.py dv/tests/cases/ysmt_test.h dv/tests/cases/ysmt_test.ld; do
    [ "$source" -nt "$commit" ] && return 1
  done
  if [[ $field == random:* ]]; then
    [ dv/scripts/gen_random.py -nt "$commit" ] && return 1
  else
    [ "dv/tests/cases/$(case_of "$field").S" -nt "$commit" ] && return 1
    [ dv/tests/cases/variants.list -nt "$commit" ] && return 1
  fi
  return 0
}

# Build the programs and their reference logs
: >"$BUILD/programs.list"
declare -A listed
declare -a test_plusargs
for i in "${selected[@]}"; do
  field=${programs[$i]}
  plus=""
  if [ -n "$field" ]; then
    while read -r thread program; do
      stem=$(program_stem "$program").t$thread
      plus="$plus +program$thread=$PROGRAMS/$stem"
      [ -n "${listed[$stem]:-}" ] && continue
      listed[$stem]=1
      program_fresh "$program" "$stem" && continue
      rm -f "$PROGRAMS/$stem.hex" "$PROGRAMS/$stem.commit"
      program_line "$program" "$thread" >>"$BUILD/programs.list"
    done < <(thread_programs "$field")
  fi
  test_plusargs[$i]=$plus
done
if ! bash dv/scripts/install_spike.sh >"$LOGS/install_spike.log" 2>&1; then
  log "ERROR: Spike could not be installed, see $LOGS/install_spike.log"
fi
programs_pid=""
if [ -s "$BUILD/programs.list" ]; then
  log "building $(wc -l <"$BUILD/programs.list") programs, ${#listed[@]} needed, beside the testbench"
  python3 dv/scripts/build_program.py --list "$BUILD/programs.list" --out "$PROGRAMS" --jobs "$JOBS" \
    >"$LOGS/programs.log" 2>&1 &
  programs_pid=$!
else
  log "all ${#listed[@]} programs up to date"
fi

# Build the testbench unless it is newer than every source
build_ok=0
if [ ! -f "$FILELIST" ]; then
  log "ERROR: $FILELIST missing"
else
  tb_files=$(
    ls dv/tb/*_pkg.sv 2>/dev/null
    ls dv/tb/*.sv | grep -v '_pkg\.sv$'
  )
  tb_files="$tb_files $(grep -E '\.sv$' dv/props/ysmt_props.f)"
  sources="$FILELIST $(grep -E '\.s?v$' "$FILELIST") $tb_files $(ls rtl/*.svh dv/tb/*.svh 2>/dev/null)"
  [ "$YSMT_COVERAGE" = 1 ] && sources="$sources dv/coverage/coverage.vlt"
  binary=$OBJ/Vysmt_tb_top
  stale=0
  if [ ! -x "$binary" ]; then
    stale=1
  else
    for source in $sources; do
      if [ ! -f "$source" ] || [ "$source" -nt "$binary" ]; then
        stale=1
        break
      fi
    done
  fi
  if [ $stale -eq 0 ]; then
    log "testbench in $OBJ is up to date"
    build_ok=1
  else
    log "building the testbench into $OBJ with $JOBS jobs"
    # shellcheck disable=SC2086
    if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -MAKEFLAGS "OPT_FAST=$TOP_OPT OPT_GLOBAL=$TOP_OPT" --build-jobs "$JOBS" --verilate-jobs "$JOBS" \
      --top-module ysmt_tb_top -Mdir "$OBJ" $VERILATOR_ARGS $YSMT_COVERAGE_FLAGS \
      +incdir+rtl +incdir+dv/tb -f "$FILELIST" $tb_files >"$LOGS/build.log" 2>&1; then
      build_ok=1
    else
      rm -f "$binary"
      log "ERROR: testbench build failed, see $LOGS/build.log"
      grep -m 10 -E "%Error" "$LOGS/build.log" | sed 's/^/[run_top]   /'
    fi
  fi
fi

# Wait for the programs
if [ -n "$programs_pid" ]; then
  wait "$programs_pid"
  grep -E "ERROR|built" "$LOGS/programs.log" | sed 's/^/[run_top] /'
fi

# Run one test and leave its verdict in NAME.result
run_test() {
  local i=$1
  local name=${names[$i]}
  local field=${programs[$i]}
  local testlog="$LOGS/$name.log"
  local verdict="$LOGS/$name.result"
  local plus=${test_plusargs[$i]} stem missing="" status t0
  t0=$SECONDS
  for stem in $plus; do
    stem=${stem#*=}
    if [ ! -f "$stem.hex" ] || [ ! -f "$stem.commit" ]; then
      missing="$missing ${stem##*/}"
    fi
  done
  if [ $build_ok -ne 1 ]; then
    echo "FAIL testbench did not build" >"$verdict"
  elif [ -z "$field" ]; then
    echo "FAIL no program given" >"$verdict"
  elif [ -n "$missing" ]; then
    echo "FAIL program or reference log missing:$missing" >"$verdict"
  else
    # shellcheck disable=SC2086
    [ "$YSMT_COVERAGE" = 1 ] && rm -f "$YSMT_COVERAGE_DATA/top_$name.dat"
    timeout "$TEST_TIMEOUT" "$OBJ/Vysmt_tb_top" +test="$name" $plus ${args[$i]} $RUN_ARGS \
      $(coverage_file "top_$name") >"$testlog" 2>&1
    status=$?
    if [ $status -eq 0 ] && ! coverage_written "top_$name" >>"$testlog"; then
      echo "FAIL coverage data missing" >"$verdict"
    elif [ $status -eq 0 ] && grep -q "^PASS $name\$" "$testlog"; then
      echo "PASS $((SECONDS - t0)) s" >"$verdict"
    elif [ $status -eq 124 ]; then
      echo "FAIL timed out after $TEST_TIMEOUT s" >"$verdict"
    else
      echo "FAIL $(grep -m 1 -E "^FAIL|ERROR|%Error|Assertion" "$testlog" || echo "exit $status, no verdict")" >"$verdict"
    fi
  fi
}

# Report one verdict
passed=0
failed=0
known_failed=0
report_test() {
  local name=${names[$1]} verdict
  verdict=$(cat "$LOGS/$name.result" 2>/dev/null || echo "FAIL no verdict")
  if [[ $verdict == PASS* ]]; then
    if [ -n "${known[$name]:-}" ]; then
      log "$name: PASS (${verdict#PASS }, listed as a known failure, it now passes)"
    else
      log "$name: PASS (${verdict#PASS })"
    fi
    passed=$((passed + 1))
  elif [ -n "${known[$name]:-}" ]; then
    log "$name: FAIL, known issue (${known[$name]}): ${verdict#FAIL }"
    known_failed=$((known_failed + 1))
  else
    log "$name: FAIL: ${verdict#FAIL }"
    failed=$((failed + 1))
  fi
}

# Run the tests, JOBS at a time, and report them in list order
for i in "${selected[@]}"; do
  rm -f "$LOGS/${names[$i]}.result"
done
declare -A running
next_report=0
for i in "${selected[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  log "${names[$i]}: running${test_plusargs[$i]//$PROGRAMS\//} ${args[$i]}"
  run_test "$i" &
  running[$i]=$!
  while [ $next_report -lt ${#selected[@]} ] && [ -f "$LOGS/${names[${selected[$next_report]}]}.result" ]; do
    report_test "${selected[$next_report]}"
    next_report=$((next_report + 1))
  done
done
wait
while [ $next_report -lt ${#selected[@]} ]; do
  report_test "${selected[$next_report]}"
  next_report=$((next_report + 1))
done

log "run time $((SECONDS - started)) s"
[ $known_failed -ne 0 ] && log "$known_failed known issues"
echo "$passed passed, $((failed + known_failed)) failed"
[ $failed -eq 0 ]
