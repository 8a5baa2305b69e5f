#!/usr/bin/env bash
# Build and run the free-list unit test in three configurations
set -uo pipefail
cd "$(dirname "$0")/../../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

out=build/rename/free_list
mkdir -p "$out"
small="+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8"
configs=(int fp int_small fp_small)
declare -A defines=(
  [int]=""
  [fp]="+define+TB_FP"
  [int_small]="$small"
  [fp_small]="+define+TB_FP $small"
)

# Take the configurations of YSMT_UNIT_PARTS only
if [ -n "${YSMT_UNIT_PARTS:-}" ]; then
  read -r -a configs <<<"$YSMT_UNIT_PARTS"
  for name in "${configs[@]}"; do
    if [ -z "${defines[$name]+set}" ]; then
      echo "free_list: unknown part $name"
      exit 1
    fi
  done
fi
jobs=$(((YSMT_JOBS + ${#configs[@]} - 1) / ${#configs[@]}))
status=0

build() {
  local name=$1
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS \
    -Irtl ${defines[$name]} --top-module tb_free_list -Mdir "$out/$name" -o sim \
    rtl/ysmt_pkg.sv rtl/ysmt_free_list.sv dv/unit/free_list/tb_free_list.sv \
    >"$out/$name.build.log" 2>&1
}

# Build every configuration side by side
declare -A builds
for name in "${configs[@]}"; do
  echo "free_list: building $name"
  build "$name" &
  builds[$name]=$!
done

# Run each configuration once its build has ended
for name in "${configs[@]}"; do
  if ! wait "${builds[$name]}"; then
    echo "free_list: build of $name FAILED, see $out/$name.build.log"
    status=1
    continue
  fi
  echo "free_list: running $name"
  "$out/$name/sim" +verilator+rand+reset+2 $(coverage_file "unit_free_list_$name") | tee "$out/$name.log"
  if [ "${PIPESTATUS[0]}" -ne 0 ] || ! grep -q '^[0-9]* passed, 0 failed$' "$out/$name.log" ||
    ! coverage_written "unit_free_list_$name"; then
    echo "free_list: $name FAILED"
    status=1
  fi
done

exit $status
