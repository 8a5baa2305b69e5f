# Test list runner of the top-level and load-store unit tests, sourced by both

jobs=$((YSMT_JOBS > 8 ? 8 : YSMT_JOBS)) started=$SECONDS
log() { echo "[$tag] $*"; }

# Read the test list, its known failures and the tests named. A known failure
# gives the pattern of its expected verdict in quotes, then its reason. Without
# a reason it takes the default given, or stops the run.
names=() args=() selected=()
declare -A known=() expected=()
read_tests() {
  local list=$1 known_list=$2 default=$3 name rest wanted count i
  shift 3
  while read -r name rest; do
    [ -n "$name" ] && names+=("$name") && args+=("$rest")
  done < <(sed 's/#.*//' "$list")
  while read -r name rest; do
    [ -n "$name" ] || continue
    [[ $rest =~ ^\"([^\"]+)\"[[:space:]]*(.*)$ ]] || { log "ERROR: known failure $name has no verdict" && exit 1; }
    expected[$name]=${BASH_REMATCH[1]} rest=${BASH_REMATCH[2]}
    grep -qE -- "${expected[$name]}" /dev/null
    [ $? -lt 2 ] || { log "ERROR: known failure $name has a verdict that is no regular expression" && exit 1; }
    [ -n "$rest$default" ] || { log "ERROR: known failure $name has no reason" && exit 1; }
    known[$name]=${rest:-$default}
  done < <(sed 's/#.*//' "$known_list" 2>/dev/null)
  [ $# -gt 0 ] || selected=("${!names[@]}")
  for wanted in "$@"; do
    count=${#selected[@]}
    for i in "${!names[@]}"; do
      [ "${names[$i]}" != "$wanted" ] || selected+=("$i")
    done
    [ ${#selected[@]} -gt "$count" ] || { log "ERROR: no test $wanted in $list" && exit 1; }
  done
  log "${#selected[@]} tests selected, $jobs jobs, build folder $build"
}

# Build the testbench with the Verilator options given, unless it is newer than
# every file of SOURCES and the build settings
build_ok=0
build_testbench() {
  local sources=$1
  shift
  # shellcheck disable=SC2086
  if [ -x "$binary" ] && [ -z "$(find $sources scripts/build_env.sh -newer "$binary" 2>&1)" ]; then
    log "testbench in $build/obj is up to date"
    build_ok=1
    return
  fi
  log "building the testbench into $build/obj with $jobs jobs"
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs "$jobs" --verilate-jobs "$jobs" \
    $YSMT_RANDOM_INIT_FLAGS -Mdir "$build/obj" "$@" >"$logs/build.log" 2>&1 && build_ok=1
  [ $build_ok -eq 1 ] || { rm -f "$binary"; log "ERROR: testbench build failed, see $logs/build.log"; }
  grep -m 10 "%Error" "$logs/build.log" | sed "s/^/[$tag]   /"
}

# Run one test and leave its verdict in NAME.result once it has ended. A
# runner's not_ready names what the test lacks, and failure is the pattern of
# the log lines that give the cause of a failure. The first of them is the
# verdict, and all of them but a bare closing FAIL line follow it when the
# testbench itself ended the run.
not_ready() { :; }
run_test() {
  local name=${names[$1]} begin=$SECONDS lacking status options
  lacking=$(not_ready "$1")
  if [ $build_ok -ne 1 ]; then
    echo "FAIL testbench did not build"
  elif [ -n "$lacking" ]; then
    echo "FAIL $lacking"
  else
    [ "$YSMT_COVERAGE" != 1 ] || rm -f "$YSMT_COVERAGE_DATA/${suite}_$name.dat"
    options="$(random_init "$name") +test=$name ${plusargs[$1]:-} ${args[$1]} ${YSMT_RUN_ARGS:-}"
    echo "random initial state, seed $(random_seed "$options")" >"$logs/$name.log"
    # shellcheck disable=SC2086
    timeout "$limit" "$binary" $options $(coverage_file "${suite}_$name") >>"$logs/$name.log" 2>&1
    status=$?
    if [ $status -eq 0 ] && ! coverage_written "${suite}_$name" >>"$logs/$name.log"; then
      echo "FAIL coverage data missing"
    elif [ $status -eq 0 ] && grep -q "^PASS $name\$" "$logs/$name.log"; then
      echo "PASS $((SECONDS - begin)) s"
    elif [ $status -eq 124 ]; then
      echo "FAIL timed out after $limit s"
    else
      echo "FAIL $(grep -m 1 -E "$failure" "$logs/$name.log" || echo "exit $status, no verdict")"
      [ $status -ne 0 ] || grep -E "$failure" "$logs/$name.log" | grep -vx "FAIL $name"
    fi
  fi >"$logs/$name.verdict"
  mv "$logs/$name.verdict" "$logs/$name.result"
}

# Report the ended tests in list order, or every test with "all". A listed
# test is a known issue only if every cause line of its log matches the
# expected verdict, so that any other failure of it fails the run.
passed=0 failed=0 known_failed=0 next=0
report() {
  local name verdict causes other
  while [ $next -lt ${#selected[@]} ]; do
    name=${names[${selected[$next]}]}
    [ "${1:-}" = all ] || [ -f "$logs/$name.result" ] || return
    verdict=$(head -n 1 "$logs/$name.result" 2>/dev/null || echo "FAIL no verdict")
    causes=$(tail -n +2 "$logs/$name.result" 2>/dev/null)
    other=$(grep -vE -- "${expected[$name]:-^}" <<<"$causes" | tail -n 1)
    if [[ $verdict == PASS* ]]; then
      log "$name: PASS (${verdict#PASS }${known[$name]:+, listed as a known failure, it now passes})"
      passed=$((passed + 1))
    elif [ -n "${known[$name]:-}" ] && [ -n "$causes" ] && [ -z "$other" ]; then
      log "$name: FAIL, known issue (${known[$name]}): ${verdict#FAIL }"
      known_failed=$((known_failed + 1))
    elif [ -n "${known[$name]:-}" ]; then
      log "$name: FAIL, not its known failure: expected \"${expected[$name]}\", seen \"${other:-${verdict#FAIL }}\""
      failed=$((failed + 1))
    else
      log "$name: FAIL: ${verdict#FAIL }"
      failed=$((failed + 1))
    fi
    next=$((next + 1))
  done
}

# Run the tests, a few at a time, and fail on a failure that is not listed
run_tests() {
  local i shown
  for i in "${selected[@]}"; do
    rm -f "$logs/${names[$i]}.result"
  done
  for i in "${selected[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    shown=${plusargs[$i]:-}
    log "${names[$i]}: running${shown//${programs:-}\//} ${args[$i]}"
    run_test "$i" &
    report
  done
  wait
  report all
  log "run time $((SECONDS - started)) s"
  [ $known_failed -eq 0 ] || log "$known_failed known issues"
  echo "$passed passed, $((failed + known_failed)) failed"
  [ $failed -eq 0 ]
}
