#!/usr/bin/env bash
# Top-level tests
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
build=${YSMT_BUILD:-build/top}
[ "$YSMT_COVERAGE" = 1 ] && build=${YSMT_BUILD:-build/coverage/top}
programs=$build/programs logs=$build/logs binary=$build/obj/Vysmt_tb_top limit=${TEST_TIMEOUT:-900}
filelist=${YSMT_FILELIST:-rtl/ysmt_engine.f} top_opt=${YSMT_TOP_OPT:--O2} jobs=$((YSMT_JOBS > 8 ? 8 : YSMT_JOBS))
started=$SECONDS
log() { echo "[run_top] $*"; }
mkdir -p "$programs" "$logs"

# Read the test list, the known failures and the tests named
names=() fields=() args=() selected=() plusargs=()
declare -A known=() listed=()
while read -r name program rest; do
  [ -n "$name" ] && names+=("$name") && fields+=("$program") && args+=("$rest")
done < <(sed 's/#.*//' dv/tests/tests.list)
while read -r name reason; do
  [ -n "$name" ] && known[$name]=${reason:-listed}
done < <(sed 's/#.*//' dv/tests/known_failures.list 2>/dev/null)
[ $# -gt 0 ] || selected=("${!names[@]}")
for wanted in "$@"; do
  count=${#selected[@]}
  for i in "${!names[@]}"; do
    [ "${names[$i]}" != "$wanted" ] || selected+=("$i")
  done
  [ ${#selected[@]} -gt "$count" ] || { log "ERROR: no test $wanted in dv/tests/tests.list" && exit 1; }
done
log "${#selected[@]} tests selected, $jobs jobs, build folder $build"

# List the programs that are older than their sources, one per thread of a
# field (tT=PROGRAM,... or one program on thread 0)
sources="dv/scripts/build_program.py dv/tests/cases/ysmt_test.h dv/tests/cases/ysmt_test.ld"
: >"$build/programs.list"
for i in "${selected[@]}"; do
  plusargs[$i]=
  while read -r thread program; do
    IFS=: read -r _ seed length kinds <<<"$program"
    stem=$program.t$thread line="$program $thread"
    case=$(awk -v name="$program" '$1 == name {print $2}' dv/tests/cases/variants.list 2>/dev/null)
    newer=$(find $sources "dv/tests/cases/${case:-$program}.S" dv/tests/cases/variants.list \
      -newer "$programs/$stem.commit" 2>/dev/null)
    if [[ $program == random:* ]]; then
      stem=rand_s${seed}_l${length:-300}${kinds:+_${kinds//,/_}}
      line="$stem $thread --seed $seed --length ${length:-300}${kinds:+ --only $kinds}"
      line=${line/% --only dense/ --dense} stem+=.t$thread
      newer=$(find $sources dv/scripts/gen_random.py -newer "$programs/$stem.commit" 2>/dev/null)
    fi
    plusargs[$i]+=" +program$thread=$programs/$stem"
    [ -z "${listed[$stem]:-}" ] || continue
    listed[$stem]=1
    [ -f "$programs/$stem.hex" ] && [ -f "$programs/$stem.commit" ] && [ -z "$newer" ] && continue
    rm -f "$programs/$stem".{hex,commit}
    echo "$line" >>"$build/programs.list"
  done < <([ -z "${fields[$i]}" ] || sed -E 's/,(t[0-9]+=)/\n\1/g' <<<"${fields[$i]}" | sed -E 's/^t([0-9]+)=/\1 /; t; s/^/0 /')
done

# Build the programs and their reference logs beside the testbench
bash dv/scripts/install_spike.sh >"$logs/install_spike.log" 2>&1 ||
  log "ERROR: Spike could not be installed, see $logs/install_spike.log"
programs_pid=
if [ -s "$build/programs.list" ]; then
  log "building $(wc -l <"$build/programs.list") programs, ${#listed[@]} needed, beside the testbench"
  python3 dv/scripts/build_program.py --list "$build/programs.list" --out "$programs" --jobs "$jobs" \
    >"$logs/programs.log" 2>&1 &
  programs_pid=$!
else
  log "all ${#listed[@]} programs up to date"
fi

# Build the testbench unless it is newer than every source
tb_files="$(ls dv/tb/*_pkg.sv 2>/dev/null) $(ls dv/tb/*.sv | grep -v '_pkg\.sv$') $(grep -E '\.sv$' dv/props/ysmt_props.f)"
build_ok=0
if [ ! -f "$filelist" ]; then
  log "ERROR: $filelist missing"
elif [ -x "$binary" ] && [ -z "$(find $filelist $(grep -E '\.s?v$' "$filelist") $tb_files \
  $(ls rtl/*.svh dv/tb/*.svh 2>/dev/null) ${YSMT_COVERAGE_FLAGS:+dv/coverage/coverage.vlt} -newer "$binary" 2>&1)" ]; then
  log "testbench in $build/obj is up to date"
  build_ok=1
else
  log "building the testbench into $build/obj with $jobs jobs"
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "OPT_FAST=$top_opt OPT_GLOBAL=$top_opt" \
    --build-jobs "$jobs" --verilate-jobs "$jobs" --top-module ysmt_tb_top -Mdir "$build/obj" ${YSMT_VERILATOR_ARGS:-} \
    $YSMT_COVERAGE_FLAGS +incdir+rtl +incdir+dv/tb -f "$filelist" $tb_files >"$logs/build.log" 2>&1 && build_ok=1
  [ $build_ok -eq 1 ] || { rm -f "$binary"; log "ERROR: testbench build failed, see $logs/build.log"; }
  grep -m 10 "%Error" "$logs/build.log" | sed 's/^/[run_top]   /'
fi
if [ -n "$programs_pid" ]; then
  wait "$programs_pid"
  grep -E "ERROR|built" "$logs/programs.log" | sed 's/^/[run_top] /'
fi

# Run one test and leave its verdict in NAME.result once it has ended
run_test() {
  local name=${names[$1]} plus=${plusargs[$1]} begin=$SECONDS program missing= status
  for program in $plus; do
    [ -f "${program#*=}.hex" ] && [ -f "${program#*=}.commit" ] || missing+=" ${program##*/}"
  done
  if [ $build_ok -ne 1 ]; then
    echo "FAIL testbench did not build"
  elif [ -z "$plus" ]; then
    echo "FAIL no program given"
  elif [ -n "$missing" ]; then
    echo "FAIL program or reference log missing:$missing"
  else
    [ "$YSMT_COVERAGE" != 1 ] || rm -f "$YSMT_COVERAGE_DATA/top_$name.dat"
    # shellcheck disable=SC2086
    timeout "$limit" "$binary" +test="$name" $plus ${args[$1]} ${YSMT_RUN_ARGS:-} $(coverage_file "top_$name") \
      >"$logs/$name.log" 2>&1
    status=$?
    if [ $status -eq 0 ] && ! coverage_written "top_$name" >>"$logs/$name.log"; then
      echo "FAIL coverage data missing"
    elif [ $status -eq 0 ] && grep -q "^PASS $name\$" "$logs/$name.log"; then
      echo "PASS $((SECONDS - begin)) s"
    elif [ $status -eq 124 ]; then
      echo "FAIL timed out after $limit s"
    else
      echo "FAIL $(grep -m 1 -E "^FAIL|ERROR|%Error|Assertion" "$logs/$name.log" || echo "exit $status, no verdict")"
    fi
  fi >"$logs/$name.verdict"
  mv "$logs/$name.verdict" "$logs/$name.result"
}

# Report the ended tests in list order, or every test with "all"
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
  log "${names[$i]}: running${plusargs[$i]//$programs\//} ${args[$i]}"
  run_test "$i" &
  report
done
wait
report all
log "run time $((SECONDS - started)) s"
[ $known_failed -eq 0 ] || log "$known_failed known issues"
echo "$passed passed, $((failed + known_failed)) failed"
[ $failed -eq 0 ]
