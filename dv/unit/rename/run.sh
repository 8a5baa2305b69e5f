#!/usr/bin/env bash
# Build and run the rename cluster test in the full and the small configuration
set -uo pipefail
cd "$(dirname "$0")/../../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

out=build/rename/cluster
mkdir -p "$out"
configs=(full small)
declare -A defines=(
  [full]=""
  [small]="+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8"
)

# Take the parts of YSMT_UNIT_PARTS only, each a configuration with its named tests (small/choice_ties)
declare -A only=()
if [ -n "${YSMT_UNIT_PARTS:-}" ]; then
  configs=()
  for part in $YSMT_UNIT_PARTS; do
    name=${part%%/*}
    if [ -z "${defines[$name]+set}" ]; then
      echo "rename: unknown part $name"
      exit 1
    fi
    configs+=("$name")
    [[ $part == */* ]] && only[$name]=${part#*/}
  done
fi
files=(rtl/ysmt_pkg.sv rtl/ysmt_ram_1r1w.sv rtl/ysmt_free_list.sv rtl/ysmt_busy_table.sv
  rtl/ysmt_map_table.sv rtl/ysmt_checkpoint.sv rtl/ysmt_partition.sv rtl/ysmt_dispatch.sv rtl/ysmt_rename.sv
  rtl/ysmt_rename_dispatch.sv dv/unit/rename/tb_rename.sv)
jobs=$(((YSMT_JOBS + ${#configs[@]} - 1) / ${#configs[@]}))
status=0

build() {
  local name=$1
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS \
    -Irtl ${defines[$name]} --top-module tb_rename -Mdir "$out/$name" -o sim "${files[@]}" \
    >"$out/$name.build.log" 2>&1
}

# Search and prove the age guard's rule beside the builds, unless only some parts were asked for
rule_pid=
if [ -z "${YSMT_UNIT_PARTS:-}" ]; then
  echo "rename: checking the age guard rule"
  bash dv/unit/rename/age_guard.sh >"$out/age_guard.log" 2>&1 &
  rule_pid=$!
fi

# Build both configurations side by side
declare -A builds
for name in "${configs[@]}"; do
  echo "rename: building $name"
  build "$name" &
  builds[$name]=$!
done

# Run each configuration once its build has ended
for name in "${configs[@]}"; do
  if ! wait "${builds[$name]}"; then
    echo "rename: build of $name FAILED, see $out/$name.build.log"
    status=1
    continue
  fi
  echo "rename: running $name${only[$name]:+ with $name tests ${only[$name]}}"
  "$out/$name/sim" +verilator+rand+reset+2 ${only[$name]:+"+only=${only[$name]}"} \
    $(coverage_file "unit_rename_$name") | tee "$out/$name.log"
  if [ "${PIPESTATUS[0]}" -ne 0 ] || ! grep -q '^[0-9]* passed, 0 failed$' "$out/$name.log" ||
    ! coverage_written "unit_rename_$name"; then
    echo "rename: $name FAILED"
    status=1
  fi
done

# Collect the check of the age guard's rule
if [ -n "$rule_pid" ]; then
  if wait "$rule_pid"; then
    tail -n 1 "$out/age_guard.log"
  else
    echo "rename: age guard rule FAILED, see $out/age_guard.log"
    tail -n 12 "$out/age_guard.log"
    status=1
  fi
else
  echo "rename: age guard rule not run, YSMT_UNIT_PARTS selects $YSMT_UNIT_PARTS"
fi

exit $status
