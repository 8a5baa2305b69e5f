#!/usr/bin/env bash
# Build and run the APB register unit test in the full and the small configuration
set -uo pipefail
cd "$(dirname "$0")/../../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

out=build/unit/regs
mkdir -p "$out"
configs=(full small)
declare -A defines=(
  [full]=""
  [small]="+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8"
)

# Take the configurations of YSMT_UNIT_PARTS only
if [ -n "${YSMT_UNIT_PARTS:-}" ]; then
  read -r -a configs <<<"$YSMT_UNIT_PARTS"
  for name in "${configs[@]}"; do
    if [ -z "${defines[$name]+set}" ]; then
      echo "regs: unknown part $name"
      exit 1
    fi
  done
fi
jobs=$(((YSMT_JOBS + ${#configs[@]} - 1) / ${#configs[@]}))
passed=0
failed=0

build() {
  local name=$1
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    -MAKEFLAGS "OPT_FAST=$YSMT_UNIT_OPT" $YSMT_UNIT_SPLIT $YSMT_COVERAGE_FLAGS \
    -Irtl ${defines[$name]} --top-module tb_regs -Mdir "$out/$name" -o sim \
    rtl/ysmt_pkg.sv rtl/ysmt_regs.sv dv/unit/regs/tb_regs.sv >"$out/$name.build.log" 2>&1
}

# Build both configurations side by side
declare -A builds
for name in "${configs[@]}"; do
  echo "regs: building $name"
  build "$name" &
  builds[$name]=$!
done

# Run each configuration once its build has ended
for name in "${configs[@]}"; do
  if ! wait "${builds[$name]}"; then
    echo "regs: build of $name FAILED, see $out/$name.build.log"
    failed=$((failed + 1))
    continue
  fi
  echo "regs: running $name"
  "$out/$name/sim" $(coverage_file "unit_regs_$name") | tee "$out/$name.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/$name.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "regs: $name ended without a result"
    failed=$((failed + 1))
    continue
  fi
  if ! coverage_written "unit_regs_$name"; then
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + ${line%% *}))
  line=${line#*, }
  failed=$((failed + ${line%% *}))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
