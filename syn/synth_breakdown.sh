#!/usr/bin/env bash
# Count generic gates per source line of one unit
set -euo pipefail
cd "$(dirname "$0")/.."

top=${1:-}
synth_limit=${SYNTH_LIMIT:-1800}
case "$top" in
  ysmt_free_list | ysmt_syn_iq0_loop) ;;
  *)
    echo "usage: syn/synth_breakdown.sh ysmt_free_list|ysmt_syn_iq0_loop" >&2
    exit 1
    ;;
esac
out=build/syn/breakdown
mkdir -p "$out"
rm -f "$out/$top.txt"
command -v yosys >/dev/null || {
  echo "breakdown: $top NOT RUN: yosys is not installed"
  exit 1
}

# Stop before technology mapping, where the source lines are still known
files="$(grep -v '^+incdir' rtl/ysmt_engine.f | tr '\n' ' ') syn/ysmt_syn_iq0_loop.sv"
cat >"$out/$top.ys" <<EOT
read_slang -D SYNTHESIS -I rtl --top $top $files
hierarchy -check -top $top
synth -top $top -flatten -run :fine
techmap
opt -fast
write_json $out/$top.json
EOT

echo "breakdown: $top: synthesizing to generic gates, limit ${synth_limit} s"
status=0
timeout "$synth_limit" yosys -q -l "$out/$top.log" -s "$out/$top.ys" >/dev/null 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  echo "breakdown: $top NOT RUN: Yosys exit $status, see $out/$top.log"
  exit 1
fi
python3 syn/cells_by_line.py "$out/$top.json" >"$out/$top.txt"
cat "$out/$top.txt"
