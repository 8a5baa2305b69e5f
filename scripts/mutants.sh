#!/usr/bin/env bash
# Mutants of the mutant table
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
# shellcheck source=scripts/build_env.sh
source scripts/build_env.sh
table=dv/mutants/mutants.tsv jobs=${MUTANTS_JOBS:-$YSMT_JOBS} limit=${MUTANTS_TIMEOUT:-1800} out=build/mutants
started=$SECONDS
mkdir -p "$out"

# Read the rows named, or every row
[ -f "$table" ] || { echo "mutants: ERROR: $table missing" && exit 1; }
mapfile -t rows < <(awk -F'\t' -v ids=" $* " '$1 ~ /^m[0-9]+$/ && (ids == "  " || index(ids, " " $1 " "))' "$table")
[ ${#rows[@]} -gt 0 ] || { echo "mutants: ERROR: no row selected" && exit 1; }
[ "$(cut -f9 "$table" | grep -cx waived)" -le 2 ] || { echo "mutants: ERROR: more than two rows are waived" && exit 1; }
echo "mutants: ${#rows[@]} mutants, $jobs at a time, limit $limit s"
mapfile -t equivalent < <(printf '%s\n' "${rows[@]}" | awk -F'\t' '$9 == "equivalent" {print $1}')
if printf '%s\n' "${rows[@]}" | cut -f8 | grep -q '^top:' &&
  ! bash dv/scripts/install_spike.sh >"$out/install_spike.log" 2>&1; then
  echo "mutants: ERROR: Spike could not be installed, see $out/install_spike.log"
fi

# Give the first line of the logs of a unit test that matches a pattern, the
# runs before the runner
first_line() {
  cat "$1"/build/unit/*.log "$1.log" 2>/dev/null | grep -E "$2" | grep -v '^unit: build of' | head -n 1 |
    sed -E 's/^[[:space:]]+//' | cut -c1-100
}
failure='^unit: .* FAILED|FAIL |^ *(MISMATCH|ERROR) |^ *[a-z_ ]*:? ?[0-9]+ passed, [1-9][0-9]* failed|[Aa]ssertion.*failed'

# Apply one mutant to a copy of the tree and run its test there
run_mutant() {
  local id file line old new test dir=$out/${1%%$'\t'*} begin=$SECONDS found indent list lint pid status=0 verdict
  IFS=$'\t' read -r id file line _ old new _ test _ <<<"$1"
  rm -rf "$dir"
  mkdir -p "$dir/build/tb"
  cp -a rtl dv scripts Makefile "$dir/"
  [ -d build/tb/venv ] && ln -s "$root/build/tb/venv" "$dir/build/tb/venv"

  # Find the old text on its line, or as the only exact match in the file
  found=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' "$dir/$file" 2>/dev/null | grep -nxF -- "$old" | cut -d: -f1)
  grep -qx "$line" <<<"$found" && found=$line
  if [ -z "$found" ] || [ "$(wc -l <<<"$found")" -gt 1 ]; then
    echo "not run: ${found:+line moved and its text is not unique}${found:-line gone}"
    return
  fi

  # Replace the line, keeping its indent, and lint the mutated module alone beside the test
  indent=$(sed -n "${found}p" "$dir/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_LINE="$indent$new" LINE_NUMBER=$found perl -i -pe '$_ = "$ENV{NEW_LINE}\n" if $. == $ENV{LINE_NUMBER}' "$dir/$file"
  diff "$file" "$dir/$file" >"$dir.diff" && echo "not run: mutant left the file unchanged" && return
  list=rtl/ysmt_engine.f
  [[ $file == rtl/lsu/* ]] && list=rtl/lsu/ysmt_lsu.f
  # shellcheck disable=SC2046
  verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing -I"$dir/rtl" --top-module "$(basename "$file" .sv)" \
    $(grep -v '^+incdir' "$dir/$list" | sed "s|^|$dir/|") >"$dir.build.log" 2>&1 &
  lint=$!

  # Stop a unit test at its first failure, because the rest cannot undo it
  if [[ $test == unit:* ]]; then
    YSMT_JOBS=1 setsid bash "$dir/scripts/unit.sh" "${test#unit:}" >"$dir.log" 2>&1 &
    pid=$!
    while kill -0 "$pid" 2>/dev/null && [ -z "$(first_line "$dir" "$failure")" ]; do
      [ $((SECONDS - begin)) -lt "$limit" ] || { status=124 && break; }
      sleep 2
    done
    kill -- -"$pid" 2>/dev/null
    wait "$pid" || [ $status -eq 124 ] || status=1
    verdict=$(first_line "$dir" "$failure")
    if [ -n "$(first_line "$dir" ': unknown (unit|part) ')" ]; then
      verdict="not run: $(first_line "$dir" ': unknown (unit|part) ')"
    elif [ $status -eq 124 ]; then
      verdict="not run: time-out after $limit s"
    elif [ -n "$verdict" ]; then
      verdict="killed: $verdict"
    elif grep -q '^unit: build of' "$dir.log"; then
      verdict="not run: build error of the testbench, see $dir.log"
    elif [ $status -ne 0 ]; then
      verdict="killed: unit test failed"
    else
      verdict=survived
    fi
  elif [[ $test == top:* || $test == lsu:* ]]; then
    if [[ $test == top:* ]]; then
      (cd "$dir" && YSMT_BUILD=build/top YSMT_JOBS=2 TEST_TIMEOUT=$limit bash dv/scripts/run_top.sh "${test#top:}")
    else
      (cd "$dir" && YSMT_LSU_BUILD=build/lsu YSMT_JOBS=1 YSMT_VERILATOR_ARGS="$lsu_split" TEST_TIMEOUT=$limit \
        bash dv/lsu/run.sh "${test#lsu:}")
    fi >"$dir.log" 2>&1
    verdict=$(head -n 1 "$dir/build/${test%%:*}/logs/${test#*:}.result" 2>/dev/null || echo "FAIL no verdict")
    case $verdict in
      PASS*) verdict=survived ;;
      *"timed out"*) verdict="not run: time-out after $limit s" ;;
      *"did not build"*) verdict="not run: build error of the testbench, see $dir.log" ;;
      *missing* | *"no verdict"*) verdict="not run: ${verdict#FAIL }, see $dir.log" ;;
      *) verdict="killed: ${verdict#FAIL }" ;;
    esac
  else
    verdict="not run: unknown test $test"
  fi

  # Let a build error of the design override the verdict, and keep the copy of a survivor only
  wait "$lint" || verdict="not run: build error, see $dir.build.log"
  [ "$verdict" = survived ] || rm -rf "$dir"
  echo "$verdict"
}

# Run the tests of one kind of the rows on the design in a copy of its own, so
# that a row never meets a test that fails without it, and so that the compiler
# cache holds the objects that the mutant copies do not change
design_run() {
  local kind=$1 copy=$out/$2 what=$3 failures=$4 tests
  shift 4
  mapfile -t tests < <(printf '%s\n' "${rows[@]}" | cut -f8 | sed -n "s/^$kind://p" | sort -u)
  [ ${#tests[@]} -gt 0 ] || return 0
  rm -rf "$copy"
  mkdir -p "$copy/build/tb"
  cp -a rtl dv scripts Makefile "$copy/"
  echo "mutants: running ${#tests[@]} $what tests on the design"
  if ! (cd "$copy" && "$@" "${tests[@]}") >"$copy.log" 2>&1; then
    grep -E "$failures" "$copy.log"
    echo "mutants: ERROR: the tests above fail on the design, see $copy.log"
    exit 1
  fi
  echo "mutants: every $what test passed on the design after $((SECONDS - started)) s"
}
design_run unit design unit 'FAILED|unknown' bash scripts/unit.sh

# Keep the load-store unit model in one C++ file per part whatever the build jobs,
# because Verilator otherwise joins the files into one per job and a row's
# single-job build then finds none of them in the cache
lsu_split="--output-groups 0"
design_run lsu design_lsu "load-store unit" 'FAIL|ERROR' \
  env YSMT_LSU_BUILD=build/lsu YSMT_VERILATOR_ARGS="$lsu_split" bash dv/lsu/run.sh

# Prove the rows that the table calls equivalent, beside the runs
for id in "${equivalent[@]}"; do
  rm -f "$out/$id.proved"
  echo "mutants: $id: proving its equivalence"
  (bash scripts/mutants_prove.sh "$id" >"$out/$id.prove.log" 2>&1 && touch "$out/$id.proved"
    tail -n 1 "$out/$id.prove.log") &
done

# Run the mutants, a few at a time, each leaving its verdict and time
for row in "${rows[@]}"; do
  rm -f "$out/${row%%$'\t'*}".{result,time}
done
for row in "${rows[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  IFS=$'\t' read -r id file line _ _ _ _ test _ <<<"$row"
  echo "mutants: $id: running $file:$line against $test"
  (
    begin=$SECONDS
    run_mutant "$row" >"$out/$id.verdict"
    echo $((SECONDS - begin)) >"$out/$id.time"
    mv "$out/$id.verdict" "$out/$id.result"
  ) &
done
wait

# Print one line per row and the totals
declare -A totals=()
printf '%-4s  %-26s  %-30s  %5s  %s\n' id line test time result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line _ _ _ _ test status _ <<<"$row"
  result=$(cat "$out/$id.result" 2>/dev/null || echo "not run: no verdict")
  kind=${result%%:*}
  if [ "$result" = survived ] && [ "$status" = waived ]; then
    kind=$status result="survived, $status in the table"
  elif [ "$result" = survived ] && [ "$status" = equivalent ]; then
    kind=$status result="survived, $status in the table and proved by scripts/mutants_prove.sh"
    [ -f "$out/$id.proved" ] || kind=survived result="survived, its equivalence not proved, see $out/$id.prove.log"
  fi
  totals[$kind]=$((${totals[$kind]:-0} + 1))
  printf '%-4s  %-26s  %-30s  %4ss  %s\n' "$id" "$(basename "$file"):$line" "$test" \
    "$(cat "$out/$id.time" 2>/dev/null || echo -)" "$result"
done
echo "mutants: run time $((SECONDS - started)) s"
echo "mutants: ${#rows[@]} rows: ${totals[killed]:-0} killed, ${totals[survived]:-0} survived," \
  "${totals[equivalent]:-0} equivalent, ${totals[waived]:-0} waived, ${totals[not run]:-0} not run"
[ -z "${totals[survived]:-}" ] && [ -z "${totals[not run]:-}" ]
