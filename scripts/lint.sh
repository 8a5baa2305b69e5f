#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."

# Waivers, each with its reason:
#   UNUSEDPARAM   package parameters are shared by every unit, and each unit uses a subset
#   SYNCASYNCNET  assertions sample rst_ni in their disable condition
waivers=(-Wno-UNUSEDPARAM -Wno-SYNCASYNCNET)

files=$(grep -v '^+incdir' rtl/ysmt_engine.f)
mkdir -p build/lint
names=()

# Start one check with its own log
run() {
  local name=$1
  shift
  echo "lint: $name"
  "$@" >"build/lint/${name// /_}.log" 2>&1 &
  names+=("$name:$!")
}

for build in full small; do
  defines=()
  if [ "$build" = small ]; then
    defines=(+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8)
  fi
  # shellcheck disable=SC2086
  run "verilator $build" verilator --lint-only -Wall "${waivers[@]}" -Irtl "${defines[@]}" \
    --top-module ysmt_engine $files
  slang_defines=()
  if [ "$build" = small ]; then
    slang_defines=(-D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8)
  fi
  # shellcheck disable=SC2086
  run "slang $build" slang -q --top ysmt_engine -I rtl "${slang_defines[@]}" $files
done

# Lint the synthesis harness of the wakeup-select loop
# shellcheck disable=SC2086
run "verilator synthesis harness" verilator --lint-only -Wall "${waivers[@]}" -Irtl \
  --top-module ysmt_syn_iq0_loop rtl/ysmt_pkg.sv rtl/ysmt_select.sv rtl/ysmt_issue_queue.sv \
  syn/ysmt_syn_iq0_loop.sv

# Read every chapter with docutils and stop at the first warning
docs_python=""
for candidate in python3 /usr/bin/python3; do
  if "$candidate" -c 'import docutils' 2>/dev/null; then
    docs_python=$candidate
    break
  fi
done
if [ -z "$docs_python" ]; then
  echo "lint: docutils is not installed" >build/lint/docutils.log
  false &
  names+=("docutils:$!")
else
  run docutils "$docs_python" -c '
import sys
import docutils.core
for path in sys.argv[1:]:
    print("docutils: reading " + path)
    with open(path, encoding="utf-8") as source:
        docutils.core.publish_doctree(source.read(), source_path=path,
                                      settings_overrides={"halt_level": 2, "report_level": 2})
' doc/*.rst doc/units/*.rst
fi

# Report the checks in order
status=0
for entry in "${names[@]}"; do
  name=${entry%:*}
  pid=${entry##*:}
  result=clean
  wait "$pid" || result=FAILED
  cat "build/lint/${name// /_}.log"
  echo "lint: $name $result"
  [ $result = clean ] || status=1
done

if [ $status -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: clean"
