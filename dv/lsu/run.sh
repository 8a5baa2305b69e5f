#!/usr/bin/env bash
# Load-store unit tests
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
build=${YSMT_LSU_BUILD:-build/lsu}
[ "$YSMT_COVERAGE" = 1 ] && build=${YSMT_LSU_BUILD:-build/coverage/lsu}
logs=$build/logs binary=$build/obj/Vysmt_lsu_tb_top limit=${TEST_TIMEOUT:-600}
tag=lsu suite=lsu failure="^ERROR|^FAIL|%Error|Assertion|watchdog"
# shellcheck source=scripts/test_list.sh
source scripts/test_list.sh
mkdir -p "$logs"

# Read the test list, the known failures and the tests named
read_tests dv/lsu/tests.list dv/lsu/known_failures.list "" "$@"

# Build the testbench once
sources="$(grep -E '\.sv$' rtl/lsu/ysmt_lsu.f) $(ls dv/lsu/tb/*.sv dv/lsu/tb/*.svh) $(cat dv/lsu/props/ysmt_lsu_props.f)"
# shellcheck disable=SC2086
build_testbench "rtl/lsu/ysmt_lsu.f dv/lsu/props/ysmt_lsu_props.f $sources rtl/ysmt_assert.svh" --timescale 1ns/1ps \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" --top-module ysmt_lsu_tb_top ${YSMT_VERILATOR_ARGS:-} $YSMT_COVERAGE_FLAGS \
  +incdir+rtl +incdir+dv/lsu/tb -f rtl/lsu/ysmt_lsu.f -f dv/lsu/props/ysmt_lsu_props.f dv/lsu/tb/ysmt_lsu_tb_pkg.sv \
  dv/lsu/tb/ysmt_lsu_tb_top.sv
run_tests
