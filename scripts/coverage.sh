#!/usr/bin/env bash
# Run the tests with coverage, merge the data and report it
#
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
min=${COVERAGE_MIN:-90}
enforce=${COVERAGE_ENFORCE:-1}
status=0
started=$SECONDS

log() { echo "[coverage] $*"; }

# Start from empty data
rm -rf "$YSMT_COVERAGE_DATA" "$out/annotated"
mkdir -p "$YSMT_COVERAGE_DATA"
for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    log "ERROR: $tool not found"
    exit 1
  fi
done

# Run the unit testbenches
log "unit testbenches with coverage, $YSMT_JOBS jobs"
t0=$SECONDS
if ! bash scripts/unit.sh; then
  log "unit testbenches FAILED"
  status=1
fi
unit_time=$((SECONDS - t0))

# Run the top-level tests
log "top-level tests with coverage, $YSMT_JOBS jobs"
t0=$SECONDS
if ! bash dv/scripts/run_top.sh; then
  log "top-level tests FAILED"
  status=1
fi
top_time=$((SECONDS - t0))
log "unit testbenches took $unit_time s, top-level tests $top_time s"

# Merge the data of every run
shopt -s nullglob
data=("$YSMT_COVERAGE_DATA"/*.dat)
log "merging ${#data[@]} coverage data files"
if [ ${#data[@]} -eq 0 ] ||
  ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
    >>"$out/merge.log" 2>&1; then
  log "ERROR: merging failed, see $out/merge.log"
  exit 1
fi

# Report lines, branches and cover points
python3 dv/coverage/report.py --info "$out/merged.info" --data "$YSMT_COVERAGE_DATA" \
  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
  --min "$min" --enforce "$enforce" --report "$out/report.txt"
report_status=$?
[ $report_status -ne 0 ] && status=1

log "run time $((SECONDS - started)) s"
if [ $status -eq 0 ]; then
  log "PASS"
else
  log "FAIL"
fi
exit $status
