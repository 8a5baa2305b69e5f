#!/usr/bin/env bash
# Run the mutants of the mutant table
#
# Usage: scripts/mutants.sh [ID ...]
# Without IDs every row runs. MUTANTS_JOBS mutants run at a time (YSMT_JOBS by
# default), each building with two jobs, and MUTANTS_TIMEOUT limits one
# mutant's test in seconds (1800). A test unit:NAME:PART,PART runs the named
# parts of the unit test only.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh

table=dv/mutants/mutants.tsv
jobs=${MUTANTS_JOBS:-$YSMT_JOBS}
limit=${MUTANTS_TIMEOUT:-1800}
out=build/mutants
started=$SECONDS

log() { echo "mutants: $*"; }

if [ ! -f "$table" ]; then
  log "ERROR: $table missing"
  exit 1
fi
mkdir -p "$out"

# Read the rows of the chosen set
declare -a ids files lines olds news tests statuses
while IFS=$'\t' read -r id file line kind old new operator test status reason; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  if [ $# -gt 0 ]; then
    [[ " $* " == *" $id "* ]] || continue
  fi
  ids+=("$id")
  files+=("$file")
  lines+=("$line")
  olds+=("$old")
  news+=("$new")
  tests+=("$test")
  statuses+=("$status")
done <"$table"
if [ ${#ids[@]} -eq 0 ]; then
  log "ERROR: no row selected"
  exit 1
fi
if [ "$(awk -F'\t' '$9 == "waived"' "$table" | wc -l)" -gt 2 ]; then
  log "ERROR: more than two rows of $table are waived"
  exit 1
fi
log "${#ids[@]} mutants, $jobs at a time, limit $limit s"

# Spike is needed by the top-level tests only, and every copy shares one install
if printf '%s\n' "${tests[@]}" | grep -q '^top:'; then
  if ! bash dv/scripts/install_spike.sh >"$out/install_spike.log" 2>&1; then
    log "ERROR: Spike could not be installed, see $out/install_spike.log"
  fi
fi

# Lines of the unit tests that mean a failed run, or any failure at all
unit_run_failure='FAIL |FAILED$|^ *(MISMATCH|ERROR) |^ *[a-z_ ]*:? ?[0-9]+ passed, [1-9][0-9]* failed|[Aa]ssertion.*failed|ended without a result'
unit_failure="$unit_run_failure|build of [a-z_]+ FAILED|: build failed"

# Copy the tree, apply one mutant and run its test, leaving the verdict in RESULT
run_mutant() {
  local index=$1
  local id=${ids[$index]} file=${files[$index]} line=${lines[$index]}
  local old=${olds[$index]} new=${news[$index]} test=${tests[$index]}
  local dir=$out/$id
  local result=$out/$id.result
  local current found count indent status begin=$SECONDS

  # Fresh copy of the sources with their times, so that nothing is rebuilt early
  rm -rf "$dir"
  mkdir -p "$dir/build/tb"
  cp -a rtl dv scripts Makefile "$dir/"
  [ -d build/tb/venv ] && ln -s "$root/build/tb/venv" "$dir/build/tb/venv"

  # Find the old text on its line, or as the only exact match in the file
  if [ ! -f "$dir/$file" ]; then
    echo "not run: line gone, $file missing" >"$result"
    return
  fi
  current=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')
  found=$line
  if [ "$current" != "$old" ]; then
    count=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' "$dir/$file" | grep -cxF -- "$old")
    if [ "$count" -eq 0 ]; then
      echo "not run: line gone" >"$result"
      return
    elif [ "$count" -gt 1 ]; then
      echo "not run: line moved and its text is not unique" >"$result"
      return
    fi
    found=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' "$dir/$file" | grep -nxF -- "$old" | cut -d: -f1)
  fi

  # Replace the line, keeping its indent
  indent=$(sed -n "${found}p" "$dir/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_LINE="$indent$new" LINE_NUMBER=$found perl -i -pe \
    '$_ = "$ENV{NEW_LINE}\n" if $. == $ENV{LINE_NUMBER}' "$dir/$file"
  if cmp -s "$file" "$dir/$file"; then
    echo "not run: mutant left the file unchanged" >"$result"
    return
  fi
  diff "$file" "$dir/$file" >"$dir.diff"

  # The mutated module must compile on its own for its test to count. The check
  # runs beside the test, and its verdict is taken when both have ended.
  local lint_pid
  verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing -I"$dir/rtl" \
    --top-module "$(basename "$file" .sv)" $(grep -v '^+incdir' "$dir/rtl/ysmt_engine.f" | sed "s|^|$dir/|") \
    >"$dir.build.log" 2>&1 &
  lint_pid=$!

  # Run the named test inside the copy
  case $test in
    unit:*)
      # Stop at the first failure the test prints, as the rest cannot undo it
      # A test named unit:NAME:PART,PART runs those parts of the unit test only
      local unit=${test#unit:} parts= pid deadline finished early=0 build_failed=0
      if [[ $unit == *:* ]]; then
        parts=${unit#*:}
        parts=${parts//,/ }
        unit=${unit%%:*}
      fi
      : >"$dir.log"
      YSMT_JOBS=2 YSMT_UNIT_PARTS=$parts setsid bash "$dir/dv/unit/$unit/run.sh" >"$dir.log" 2>&1 &
      pid=$!
      deadline=$((SECONDS + limit))
      status=0
      while kill -0 "$pid" 2>/dev/null; do
        if grep -qE "$unit_failure" "$dir.log"; then
          early=1
          kill -- -"$pid" 2>/dev/null
          break
        fi
        if [ $SECONDS -ge $deadline ]; then
          status=124
          kill -- -"$pid" 2>/dev/null
          break
        fi
        sleep 2
      done
      wait "$pid"
      finished=$?
      [ $status -eq 124 ] || [ $early -eq 1 ] || status=$finished
      grep -qE "build of [a-z_]+ FAILED|: build failed" "$dir.log" && build_failed=1
      if grep -q ": unknown part " "$dir.log"; then
        echo "not run: $(grep -m 1 ": unknown part " "$dir.log")" >"$result"
      elif [ $status -eq 124 ]; then
        echo "not run: time-out after $limit s" >"$result"
      elif [ $build_failed -eq 1 ] && ! grep -qE "$unit_run_failure" "$dir.log"; then
        echo "not run: build error of the testbench, see $dir.log" >"$result"
      elif [ $early -eq 1 ] || [ $status -ne 0 ]; then
        echo "killed: $(grep -m 1 -E "$unit_failure" "$dir.log" | sed -E 's/^[[:space:]]+//' | cut -c1-100)" >"$result"
      else
        echo "survived" >"$result"
      fi
      ;;
    top:*)
      (cd "$dir" && YSMT_BUILD=build/top YSMT_JOBS=2 TEST_TIMEOUT=$limit \
        bash dv/scripts/run_top.sh "${test#top:}") >"$dir.log" 2>&1
      local verdict
      verdict=$(cat "$dir/build/top/logs/${test#top:}.result" 2>/dev/null || echo "FAIL no verdict")
      if [[ $verdict == PASS* ]]; then
        echo "survived" >"$result"
      elif [[ $verdict == *"timed out"* ]]; then
        echo "not run: time-out after $limit s" >"$result"
      elif [[ $verdict == *"did not build"* || $verdict == *"missing"* || $verdict == *"no verdict"* ]]; then
        echo "not run: ${verdict#FAIL }" >"$result"
      else
        echo "killed: ${verdict#FAIL }" >"$result"
      fi
      ;;
    *)
      echo "not run: unknown test $test" >"$result"
      ;;
  esac

  # A build error of the design overrides the test's verdict
  if ! wait "$lint_pid"; then
    echo "not run: build error, see $dir.build.log" >"$result"
  fi

  # Keep the copy of a survivor only
  grep -q '^survived' "$result" || rm -rf "$dir"
  echo $((SECONDS - begin)) >"$out/$id.time"
}

# Run the mutants, a few at a time
for index in "${!ids[@]}"; do
  rm -f "$out/${ids[$index]}.result" "$out/${ids[$index]}.time"
done
for index in "${!ids[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  log "${ids[$index]}: running ${files[$index]}:${lines[$index]} against ${tests[$index]}"
  run_mutant "$index" &
done
wait

# Summary table
survivors=0
not_run=0
killed=0
equivalent=0
waived=0
printf '%-4s  %-26s  %-30s  %5s  %s\n' id line test time result
for index in "${!ids[@]}"; do
  id=${ids[$index]}
  result=$(cat "$out/$id.result" 2>/dev/null || echo "not run: no verdict")
  case $result in
    killed*) killed=$((killed + 1)) ;;
    survived*)
      case ${statuses[$index]} in
        equivalent)
          result="survived, equivalent in the table"
          equivalent=$((equivalent + 1))
          ;;
        waived)
          result="survived, waived in the table"
          waived=$((waived + 1))
          ;;
        *) survivors=$((survivors + 1)) ;;
      esac
      ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%-4s  %-26s  %-30s  %4ss  %s\n' "$id" "$(basename "${files[$index]}"):${lines[$index]}" \
    "${tests[$index]}" "$(cat "$out/$id.time" 2>/dev/null || echo -)" "$result"
done
log "run time $((SECONDS - started)) s"
log "${#ids[@]} rows: $killed killed, $survivors survived, $equivalent equivalent, $waived waived, $not_run not run"
[ $survivors -eq 0 ] && [ $not_run -eq 0 ]
