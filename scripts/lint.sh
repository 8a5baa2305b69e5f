#!/usr/bin/env bash
# Lint of every shipped build and of the documents
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/lint
files=$(grep -v '^+incdir' rtl/ysmt_engine.f)
small="YSMT_NUM_THREADS=2 YSMT_INT_SPARE=8 YSMT_FP_SPARE=8"
checks=()

# Waive UNUSEDPARAM, because each unit uses a subset of the package
# parameters, and SYNCASYNCNET, because assertions sample rst_ni to disable
verilator_lint=(verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Irtl)

# Start one check with its own log
check() {
  echo "lint: starting $1"
  "${@:2}" >"build/lint/${1// /_}.log" 2>&1 &
  checks+=("$1:$!")
}

# Check both builds in both tools, the synthesis harness and every chapter,
# stopping docutils at the first warning
check "verilator full" "${verilator_lint[@]}" --top-module ysmt_engine $files
check "verilator small" "${verilator_lint[@]}" ${small//YSMT/+define+YSMT} --top-module ysmt_engine $files
check "slang full" slang -q --top ysmt_engine -I rtl $files
check "slang small" slang -q --top ysmt_engine -I rtl ${small//YSMT/-D YSMT} $files
check "verilator synthesis harness" "${verilator_lint[@]}" --top-module ysmt_syn_iq0_loop \
  rtl/ysmt_pkg.sv rtl/ysmt_select.sv rtl/ysmt_issue_queue.sv syn/ysmt_syn_iq0_loop.sv
python=$(for candidate in python3 /usr/bin/python3; do
  "$candidate" -c 'import docutils' 2>/dev/null && echo "$candidate" && break
done)
if [ -z "$python" ]; then
  check docutils sh -c 'echo "docutils is not installed" && false'
else
  check docutils "$python" -c '
import sys, docutils.core
for path in sys.argv[1:]:
    print("docutils: reading " + path)
    docutils.core.publish_doctree(open(path, encoding="utf-8").read(), source_path=path,
                                  settings_overrides={"halt_level": 2, "report_level": 2})
' doc/*.rst doc/units/*.rst
fi

# Report the checks in order
status=0
for entry in "${checks[@]}"; do
  name=${entry%:*} result=clean
  wait "${entry##*:}" || result=FAILED status=1
  cat "build/lint/${name// /_}.log"
  echo "lint: $name $result"
done
[ $status -eq 0 ] && echo "lint: clean" || echo "lint: FAILED"
exit $status
