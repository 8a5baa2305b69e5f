#!/usr/bin/env bash
# Lint of every shipped build and of the documents
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/lint
files=$(grep -v '^+incdir' rtl/ysmt_engine.f)
lsu_files=$(grep -v '^+incdir' rtl/lsu/ysmt_lsu.f)
small="YSMT_NUM_THREADS=2 YSMT_INT_SPARE=8 YSMT_FP_SPARE=8"
jobs=${YSMT_JOBS:-$(nproc)} checks=()

# Waive UNUSEDPARAM, because each unit of the engine and of the LSU uses a
# subset of its package parameters, and SYNCASYNCNET, because assertions
# sample rst_ni to disable
verilator_lint=(verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Irtl)

# Start one check with its own log and result, at most YSMT_JOBS at a time
check() {
  local log=build/lint/${1// /_}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  echo "lint: starting $1"
  rm -f "$log.status"
  { "${@:2}" >"$log.log" 2>&1; echo $? >"$log.status"; } &
  checks+=("$1")
}

# Check the chapters of one folder with docutils, stopping at the first warning
docs() {
  [ -n "$python" ] || { echo "docutils is not installed"; return 1; }
  compgen -G "$1/*.rst" >/dev/null || { echo "no chapter in $1"; return 1; }
  "$python" -c '
import sys, docutils.core
for path in sys.argv[1:]:
    print("docutils: reading " + path)
    docutils.core.publish_doctree(open(path, encoding="utf-8").read(), source_path=path,
                                  settings_overrides={"halt_level": 2, "report_level": 2})
' "$1"/*.rst
}
python=$(for candidate in python3 /usr/bin/python3; do
  "$candidate" -c 'import docutils' 2>/dev/null && echo "$candidate" && break
done)

# Check both engine builds and the LSU in both tools, the synthesis harness
# and every chapter
check "verilator full" "${verilator_lint[@]}" --top-module ysmt_engine $files
check "verilator small" "${verilator_lint[@]}" ${small//YSMT/+define+YSMT} --top-module ysmt_engine $files
check "slang full" slang -q --top ysmt_engine -I rtl $files
check "slang small" slang -q --top ysmt_engine -I rtl ${small//YSMT/-D YSMT} $files
check "verilator synthesis harness" "${verilator_lint[@]}" --top-module ysmt_syn_iq0_loop \
  rtl/ysmt_pkg.sv rtl/ysmt_select.sv rtl/ysmt_issue_queue.sv syn/ysmt_syn_iq0_loop.sv
check "verilator lsu" "${verilator_lint[@]}" --top-module ysmt_lsu $lsu_files
check "slang lsu" slang -q --top ysmt_lsu -I rtl $lsu_files
check docutils docs doc
check "docutils units" docs doc/units
check "docutils lsu" docs doc/lsu
wait

# Report the checks in order
status=0
for name in "${checks[@]}"; do
  log=build/lint/${name// /_} result=clean
  [ "$(cat "$log.status" 2>/dev/null)" = 0 ] || result=FAILED status=1
  cat "$log.log"
  echo "lint: $name $result"
done
[ $status -eq 0 ] && echo "lint: clean" || echo "lint: FAILED"
exit $status
