#!/usr/bin/env bash
# Top-level tests
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
build=${YSMT_BUILD:-build/top}
[ "$YSMT_COVERAGE" = 1 ] && build=${YSMT_BUILD:-build/coverage/top}
programs=$build/programs logs=$build/logs binary=$build/obj/Vysmt_tb_top limit=${TEST_TIMEOUT:-900}
filelist=${YSMT_FILELIST:-rtl/ysmt_engine.f} top_opt=${YSMT_TOP_OPT:--O2}
tag=run_top suite=top failure="^FAIL|ERROR|%Error|Assertion"
# shellcheck source=scripts/test_list.sh
source scripts/test_list.sh
mkdir -p "$programs" "$logs"

# Read the test list, the known failures and the tests named
fields=() plusargs=()
declare -A listed=()
read_tests dv/tests/tests.list dv/tests/known_failures.list listed "$@"
for i in "${!names[@]}"; do
  read -r "fields[$i]" "args[$i]" <<<"${args[$i]}"
done

# List the programs that are older than their sources, one per thread of a
# field (tT=PROGRAM,... or one program on thread 0)
sources="dv/scripts/build_program.py dv/tests/cases/ysmt_test.h dv/tests/cases/ysmt_test.ld"
: >"$build/programs.list"
for i in "${selected[@]}"; do
  plusargs[$i]=
  while read -r thread program; do
    IFS=: read -r _ seed length kinds <<<"$program"
    stem=$program.t$thread line="$program $thread"
    case=$(awk -v name="$program" '$1 == name {print $2}' dv/tests/cases/variants.list 2>/dev/null)
    newer=$(find $sources "dv/tests/cases/${case:-$program}.S" dv/tests/cases/variants.list \
      -newer "$programs/$stem.commit" 2>/dev/null)
    if [[ $program == random:* ]]; then
      stem=rand_s${seed}_l${length:-300}${kinds:+_${kinds//,/_}}
      line="$stem $thread --seed $seed --length ${length:-300}${kinds:+ --only $kinds}"
      line=${line/% --only dense/ --dense} stem+=.t$thread
      newer=$(find $sources dv/scripts/gen_random.py -newer "$programs/$stem.commit" 2>/dev/null)
    fi
    plusargs[$i]+=" +program$thread=$programs/$stem"
    [ -z "${listed[$stem]:-}" ] || continue
    listed[$stem]=1
    [ -f "$programs/$stem.hex" ] && [ -f "$programs/$stem.commit" ] && [ -z "$newer" ] && continue
    rm -f "$programs/$stem".{hex,commit}
    echo "$line" >>"$build/programs.list"
  done < <([ -z "${fields[$i]}" ] || sed -E 's/,(t[0-9]+=)/\n\1/g' <<<"${fields[$i]}" | sed -E 's/^t([0-9]+)=/\1 /; t; s/^/0 /')
done

# Build the programs and their reference logs beside the testbench
bash dv/scripts/install_spike.sh >"$logs/install_spike.log" 2>&1 ||
  log "ERROR: Spike could not be installed, see $logs/install_spike.log"
programs_pid=
if [ -s "$build/programs.list" ]; then
  log "building $(wc -l <"$build/programs.list") programs, ${#listed[@]} needed, beside the testbench"
  python3 dv/scripts/build_program.py --list "$build/programs.list" --out "$programs" --jobs "$jobs" \
    >"$logs/programs.log" 2>&1 &
  programs_pid=$!
else
  log "all ${#listed[@]} programs up to date"
fi

# Build the testbench unless it is newer than every source
tb_files="$(ls dv/tb/*_pkg.sv 2>/dev/null) $(ls dv/tb/*.sv | grep -v '_pkg\.sv$') $(grep -E '\.sv$' dv/props/ysmt_props.f)"
if [ -f "$filelist" ]; then
  # shellcheck disable=SC2086
  build_testbench "$filelist $(grep -E '\.s?v$' "$filelist") $tb_files $(ls rtl/*.svh dv/tb/*.svh 2>/dev/null) \
    ${YSMT_COVERAGE_FLAGS:+dv/coverage/coverage.vlt}" -MAKEFLAGS "OPT_FAST=$top_opt OPT_GLOBAL=$top_opt" \
    --top-module ysmt_tb_top ${YSMT_VERILATOR_ARGS:-} $YSMT_COVERAGE_FLAGS +incdir+rtl +incdir+dv/tb -f "$filelist" $tb_files
else
  log "ERROR: $filelist missing"
fi
if [ -n "$programs_pid" ]; then
  wait "$programs_pid"
  grep -E "ERROR|built" "$logs/programs.log" | sed 's/^/[run_top] /'
fi

# Name the programs or reference logs that a test lacks
not_ready() {
  local program missing=
  [ -n "${plusargs[$1]}" ] || { echo "no program given" && return; }
  for program in ${plusargs[$1]}; do
    [ -f "${program#*=}.hex" ] && [ -f "${program#*=}.commit" ] || missing+=" ${program##*/}"
  done
  [ -z "$missing" ] || echo "program or reference log missing:$missing"
}
run_tests
