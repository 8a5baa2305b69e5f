#!/usr/bin/env bash
# Unit testbenches
set -uo pipefail
cd "$(dirname "$0")/.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
out=${YSMT_UNIT_BUILD:-build/unit}
small="+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8"
declare -A defaults=([regs]="full small" [free_list]="int fp int_small fp_small" [rename]="full small"
  [rob]="steady:11 mispredict:23 nocheckpoint:37 exceptions:41 control:53 pressure:67 static:79 headrace:83 headrace:89"
  [issue_queue]="issue_queue schedule")
declare -A modules=([regs]="regs" [free_list]="free_list" [issue_queue]="select issue_queue"
  [rename]="ram_1r1w free_list busy_table map_table checkpoint partition dispatch rename rename_dispatch"
  [rob]="ram_1r1w rob rob_commit recovery retire commit_recovery"
  [schedule]="select issue_queue replay wakeup issue_stage schedule")

# Set the build, top, defines and plusargs of one part, or fail on an unknown part
describe() {
  build=$1 top=tb_$1 defines=${YSMT_UNIT_DEFINES:-} args=
  if [[ $1:$2 =~ ^free_list:(int|fp)(_small)?$ ]]; then
    build=$1_$2
    [ "${BASH_REMATCH[1]}" = int ] || defines+=" +define+TB_FP"
    [ -z "${BASH_REMATCH[2]}" ] || defines+=" $small"
  elif [[ $1:$2 =~ ^(regs:|rename:)(full|small)$ || $1:$2 =~ ^(rename:)(full|small)/([A-Za-z0-9_]+)$ ]]; then
    build=$1_${BASH_REMATCH[2]} args=${BASH_REMATCH[3]:++only=${BASH_REMATCH[3]}}
    [ "${BASH_REMATCH[2]}" = full ] || defines+=" $small"
  elif [[ $1:$2 =~ ^rob:(steady|mispredict|nocheckpoint|exceptions|control|static|headrace|pressure):([0-9]+)$ ]]; then
    args="+test=${BASH_REMATCH[1]/static/control} +seed=${BASH_REMATCH[2]}"
    [ "${BASH_REMATCH[1]}" != static ] || args+=" +static=1"
  elif [[ $1:$2 =~ ^issue_queue:(issue_queue|schedule)$ ]]; then
    build=$2 top=tb_$2 args=
  else
    return 1
  fi
}

# Build one testbench, then run its parts in order and leave a result file for each that passes
build_and_run() {
  local unit=${units[$1]} part name log files=rtl/ysmt_pkg.sv module options
  describe "$unit" "${parts[$1]%% *}"
  for module in ${modules[${top#tb_}]}; do
    files+=" rtl/ysmt_$module.sv"
  done
  mkdir -p "$out/$1"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -j "$2" \
    -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS $YSMT_RANDOM_INIT_FLAGS -Irtl $defines \
    --top-module "$top" \
    -Mdir "$out/$1" -o sim $files "dv/unit/$unit/$top.sv" >"$out/$1/build.log" 2>&1; then
    echo "unit: build of $1 FAILED, see $out/$1/build.log"
    grep -m 5 '%Error' "$out/$1/build.log"
    return
  fi
  for part in ${parts[$1]}; do
    describe "$unit" "$part"
    name=${unit}_${part//[:\/]/_} log=$out/${unit}_${part//[:\/]/_}.log
    options="$(random_init "$name") $args ${YSMT_UNIT_ARGS:-}"
    echo "unit: running $unit:$part from random initial state, seed $(random_seed "$options")"
    echo "random initial state, seed $(random_seed "$options")" >"$log"

    # Flush every line, so that a mutant run sees the first failure at once
    # shellcheck disable=SC2086
    if stdbuf -oL "$out/$1/sim" $options $(coverage_file "unit_$name") >>"$log" 2>&1 &&
      grep -qE '^[0-9]+ passed, 0 failed$' "$log" && ! grep -qE '^[0-9]+ passed, [1-9]' "$log" &&
      coverage_written "unit_$name" >>"$log"; then
      touch "$out/$name.passed"
      echo "unit: $unit:$part passed"
    else
      echo "unit: $unit:$part FAILED, see $log"
      grep -m 10 -E 'FAIL|MISMATCH|ERROR|%Error|[Aa]ssertion|unknown part|coverage data|passed, ' "$log"
    fi
  done
}

# Take the parts named as UNIT or UNIT:PART,PART, or every part
[ $# -gt 0 ] || set -- regs free_list rename rob issue_queue
declare -A units parts
order=() names=()
for argument in "$@"; do
  unit=${argument%%:*} list=${argument#*:}
  [ -n "${defaults[$unit]:-}" ] || { echo "unit: unknown unit $unit" && exit 1; }
  [[ $argument == *:* ]] || list=${defaults[$unit]}
  for part in ${list//,/ }; do
    describe "$unit" "$part" || { echo "unit: $unit: unknown part $part" && exit 1; }
    [ -n "${parts[$build]:-}" ] || order+=("$build")
    units[$build]=$unit parts[$build]+="$part "
    names+=("${unit}_${part//[:\/]/_}")
    rm -f "$out/${names[-1]}.passed"
  done
done
mkdir -p "$out"

# Search the age guard's rule beside the builds when the whole rename unit runs
if [[ " $* " == *" rename "* ]]; then
  names+=(rename_rule)
  rm -f "$out/rename_rule.passed"
  echo "unit: searching the age guard rule of rename"
  (bash dv/unit/rename/age_guard.sh >"$out/rename_rule.log" 2>&1 && touch "$out/rename_rule.passed"
    tail -n 1 "$out/rename_rule.log") &
fi

# Build the first testbench alone, so that the others find the Verilator
# runtime in the compiler cache, then the others side by side
started=$SECONDS
echo "unit: ${#names[@]} parts in ${#order[@]} builds, $YSMT_JOBS jobs"
build_and_run "${order[0]}" "$YSMT_JOBS"
for build in "${order[@]:1}"; do
  build_and_run "$build" $(((YSMT_JOBS + ${#order[@]} - 2) / (${#order[@]} - 1))) &
done
wait
passed=$(for name in "${names[@]}"; do [ -f "$out/$name.passed" ] && echo; done | wc -l)
echo "unit: run time $((SECONDS - started)) s"
echo "unit: $passed passed, $((${#names[@]} - passed)) failed"
[ "$passed" -eq ${#names[@]} ]
