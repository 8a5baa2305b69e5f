#!/usr/bin/env bash
# Run the tests with coverage, merge the data and report it
#
# Usage: scripts/coverage.sh [unit|top|report|all]
# The unit testbenches and the top-level tests run as in make test, built with
# line, branch and cover point coverage, so their verdicts are the test results.
# COVERAGE_MIN sets the target in percent (90), COVERAGE_ENFORCE=0 prints the
# verdict of the target without failing on it.
set -uo pipefail
cd "$(dirname "$0")/.."
export YSMT_COVERAGE=1
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

out=build/coverage
mode=${1:-all}
min=${COVERAGE_MIN:-90}
enforce=${COVERAGE_ENFORCE:-1}
status=0
started=$SECONDS

log() { echo "[coverage] $*"; }

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    log "ERROR: $tool not found"
    exit 1
  fi
done
mkdir -p "$YSMT_COVERAGE_DATA"

# Run the unit testbenches
run_unit() {
  local t0=$SECONDS
  rm -f "$YSMT_COVERAGE_DATA"/unit_*.dat
  log "unit testbenches with coverage, $YSMT_JOBS jobs"
  if ! bash scripts/unit.sh; then
    log "unit testbenches FAILED"
    status=1
  fi
  log "unit testbenches took $((SECONDS - t0)) s"
}

# Run the top-level tests
run_top() {
  local t0=$SECONDS
  rm -f "$YSMT_COVERAGE_DATA"/top_*.dat
  log "top-level tests with coverage, $YSMT_JOBS jobs"
  if ! bash dv/scripts/run_top.sh; then
    log "top-level tests FAILED"
    status=1
  fi
  log "top-level tests took $((SECONDS - t0)) s"
}

# Merge the data of every run and report lines, branches and cover points
report() {
  local data
  shopt -s nullglob
  data=("$YSMT_COVERAGE_DATA"/*.dat)
  for suite in unit top; do
    if ! compgen -G "$YSMT_COVERAGE_DATA/${suite}_*.dat" >/dev/null; then
      log "ERROR: no coverage data of the $suite tests in $YSMT_COVERAGE_DATA"
      status=1
      return
    fi
  done
  log "merging ${#data[@]} coverage data files"
  rm -rf "$out/annotated"
  if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
    ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
    ! verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
      >>"$out/merge.log" 2>&1; then
    log "ERROR: merging failed, see $out/merge.log"
    status=1
    return
  fi
  if ! python3 dv/coverage/report.py --info "$out/merged.info" --data "$YSMT_COVERAGE_DATA" \
    --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
    --min "$min" --enforce "$enforce" --report "$out/report.txt"; then
    status=1
  fi
}

case $mode in
  unit) run_unit ;;
  top) run_top ;;
  report) report ;;
  all)
    run_unit
    run_top
    report
    ;;
  *)
    log "ERROR: unknown mode $mode"
    exit 1
    ;;
esac

log "$mode: run time $((SECONDS - started)) s"
if [ $status -eq 0 ]; then
  log "$mode: PASS"
else
  log "$mode: FAIL"
fi
exit $status
