#!/usr/bin/env bash
# Lay out one unit with the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD

unit=${PNR_UNIT:-}

# Name the engine instance whose budgets the unit takes
# IQ1, MQ, FQ and the FP free list and busy table are further instances of a module, so
# their names differ from the module's (config.mk sets the module and its parameters).
case "$unit" in
  ysmt_issue_queue) instance=u_iq0 ;;
  ysmt_free_list | ysmt_busy_table) instance=u_int_${unit#ysmt_} ;;
  ysmt_iq1 | ysmt_mq | ysmt_fq | ysmt_fp_free_list | ysmt_fp_busy_table | ysmt_partition | ysmt_rob | ysmt_rob_commit | \
    ysmt_recovery | ysmt_replay | ysmt_checkpoint | ysmt_regs | ysmt_retire | ysmt_issue_stage | ysmt_wakeup | \
    ysmt_dispatch | ysmt_rename | ysmt_map_table)
    instance=u_${unit#ysmt_}
    ;;
  ysmt_lsu_*)
    [ -f "rtl/lsu/$unit.sv" ] || { echo "pnr: no LSU unit rtl/lsu/$unit.sv" >&2; exit 1; }
    instance=
    ;;
  *)
    echo "usage: PNR_UNIT=<unit> make pnr (for example PNR_UNIT=ysmt_partition)" >&2
    exit 1
    ;;
esac

# Take the flat budgets for a unit of the LSU, which has no engine run
out=$root/build/pnr/$unit
budget=${PNR_BUDGET_SDC:-$root/build/budgets/$instance.sdc}
[ -n "$instance" ] || budget=${PNR_BUDGET_SDC:-$root/syn/pnr/flat_budget.sdc}

# Check the tools and the budgets
not_run() { echo "pnr: $unit NOT RUN: $1" && exit 1; }
for tool in openroad yosys make; do
  command -v "$tool" >/dev/null || not_run "$tool is not installed"
done
[ -n "${FLOW_HOME:-}" ] || not_run "FLOW_HOME is not set"
[ -f "$budget" ] || not_run "no budget $budget (run syn/unit_budgets.sh on an engine run)"
mkdir -p "$out"

# Run the flow in the unit folder, and check its reports
run_flow() {
  (
    cd "$out"
    export PNR_UNIT=$unit PNR_BUDGET_SDC=$out/budget.sdc
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$out" \
      NUM_CORES="${NUM_CORES:-4}" POST_FINAL_REPORT_TCL="$root/syn/pnr/corners.tcl" "$@"
  ) >>"$out/flow.log" 2>&1
}
check_reports() {
  local check=0
  python3 syn/pnr_check.py "$out" "$unit" || check=$?
  [ "$status" -eq 0 ] && [ "$check" -eq 0 ]
}

# Time a finished layout again with other budgets
# PNR_RETIME=1 keeps the placement, clock tree and routing of the last run and only
# repeats the final report, so a layout made with the flat budgets can be timed with
# the engine budgets. The budgets the layout was made with stay in layout_budget.sdc.
if [ "${PNR_RETIME:-0}" = 1 ]; then
  results=$out/results/asap7/$unit/base
  [ -f "$results/6_1_fill.odb" ] || not_run "no finished layout in $out"
  [ -f "$out/layout_budget.sdc" ] || cp "$out/budget.sdc" "$out/layout_budget.sdc"
  cp "$budget" "$out/budget.sdc"
  cp syn/pnr/constraints.sdc "$results/6_1_fill.sdc"
  rm -f "$out/logs/asap7/$unit/base/6_report.log" "$out/reports/asap7/$unit/base/6_corners.rpt"
  echo "pnr: $unit: timing the layout again with the budgets $budget"
  status=0
  run_flow finish || status=$?
  check_reports
  exit
fi

# Lay out again a layout that was only timed with these budgets
if [ -f "$out/layout_budget.sdc" ]; then
  rm -f "$out/layout_budget.sdc" "$out/results/asap7/$unit/base/1_synth.odb" \
    "$out/results/asap7/$unit/base/1_synth.sdc"
fi

# Take new budgets from the netlist check on
# The folder is kept, so a rerun starts at the first step whose inputs changed. The
# budgets are read when the synthesized netlist is checked (1_synth), and the Yosys
# netlist before it does not depend on them.
if ! cmp -s "$budget" "$out/budget.sdc"; then
  cp "$budget" "$out/budget.sdc"
  rm -f "$out/results/asap7/$unit/base/1_synth.odb" "$out/results/asap7/$unit/base/1_synth.sdc"
fi

# Run the flow to the final report, or to PNR_TARGET
echo "pnr: $unit: flow started $(date -u '+%H:%M:%S'), budgets $budget, folder $out"
status=0
# shellcheck disable=SC2086
run_flow ${PNR_TARGET:-} || status=$?
echo "pnr: $unit: flow ended $(date -u '+%H:%M:%S') with status $status"
[ -z "${PNR_TARGET:-}" ] || exit "$status"

check_reports
