#!/usr/bin/env bash
# Run the formal proofs
set -uo pipefail
cd "$(dirname "$0")/.."

YSMT_JOBS=${YSMT_JOBS:-$(nproc 2>/dev/null || echo 2)}
limit=${FORMAL_TIMEOUT:-1200} wall_limit=${FORMAL_WALL_LIMIT:-7200}
out=build/formal
known_list=formal/known_failures.list

# Check the tools
missing=0
for tool in sby yosys yosys-abc yices-smt2 bitwuzla boolector timeout; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found" && missing=1; }
done
[ $missing -eq 0 ] || { echo "formal: FAILED, tools missing" && exit 1; }

# List the tasks of one proof file, or nothing for a file without tasks
tasks_of() {
  awk '/^\[tasks\]/ {s = 1; next} /^\[/ {s = 0} s && NF && $1 !~ /^#/ {print $1}' "$1"
}

# Read one option of a task, from plain lines and from lines that name the task
option_of() {
  awk -v task="$2" -v key="$3" '
    /^\[options\]/ {s = 1; next}
    /^\[/ {s = 0}
    !s || !NF {next}
    {
      rest = $0
      colon = index($0, ":")
      if (colon > 0) {
        count = split(substr($0, 1, colon - 1), names, " ")
        hit = 0
        for (i = 1; i <= count; i++) if (names[i] == task) hit = 1
        if (!hit) next
        rest = substr($0, colon + 1)
      }
      split(rest, words, " ")
      if (words[1] == key) value = words[2]
    }
    END {print value}' "$1"
}

# Split a run name into its file and task
file_of() { echo "formal/${1%%:*}.sby"; }
task_of() { [[ $1 != *:* ]] || echo "${1#*:}"; }

# Collect the runs, one per task
names=()
add_file() {
  local name=$1 task found=0
  while read -r task; do
    names+=("$name:$task")
    found=1
  done < <(tasks_of "formal/$name.sby")
  [ $found -eq 1 ] || names+=("$name")
}

if [ $# -eq 0 ]; then
  for file in formal/*.sby; do
    [ -f "$file" ] && set -- "$@" "$(basename "$file" .sby)"
  done
fi
for name in "$@"; do
  if [[ $name == *:* ]] || [ ! -f "formal/$name.sby" ]; then
    names+=("$name")
  else
    add_file "$name"
  fi
done
[ ${#names[@]} -gt 0 ] || { echo "formal: FAILED, no proofs in formal/" && exit 1; }

# Describe the mode of one run from its options and engine
describe() {
  local file task mode depth engine
  file=$(file_of "$1")
  task=$(task_of "$1")
  mode=$(option_of "$file" "$task" mode)
  depth=$(option_of "$file" "$task" depth)
  engine=$(awk '/^\[engines\]/ {s = 1; next} /^\[/ {s = 0} s && NF {sub(/^[^ ]*: */, ""); print $1, $2; exit}' "$file")
  depth=${depth:-20}
  case "$mode:${engine%% *}" in
    bmc:* | cover:*) echo "$mode depth $depth" ;;
    prove:abc) echo "prove by ${engine#* }" ;;
    prove:*) echo "prove by induction depth $depth" ;;
    *) echo "unknown mode '$mode'" ;;
  esac
}

# Name the cover task of the same file and depth as a bounded run
cover_of() {
  local name=$1 file depth task
  file=$(file_of "$name")
  depth=$(option_of "$file" "$(task_of "$name")" depth)
  while read -r task; do
    if [ "$(option_of "$file" "$task" mode)" = cover ] &&
      [ "$(option_of "$file" "$task" depth)" = "$depth" ]; then
      echo "${name%%:*}:$task"
      return
    fi
  done < <(tasks_of "$file")
}

# Run one task and write its result line
run_one() {
  local name=$1 base=${1//:/_} proof=${1%%:*} task dir start status rc verdict cpu
  task=$(task_of "$name")
  dir=$out/$base
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$out"
  # Limit the CPU time of every process rather than the wall-clock time, so that
  # a run starved by the test builds on a small machine is not cut short
  (
    cd formal
    ulimit -S -t "$limit" && ulimit -H -t $((limit + 10))
    timeout -k 10 "$wall_limit" nice -n 5 sby -f -d "../$dir" "$proof.sby" $task
  ) >"$out/$base.log" 2>&1
  rc=$?
  status=$(grep -Eo 'DONE \([A-Z]+, rc=[0-9]+\)' "$out/$base.log" | tail -n 1)
  cpu=$(grep -Eo 'Elapsed process time .*\(([0-9]+)\)' "$out/$base.log" | grep -Eo '[0-9]+\)$' | tr -d ')')
  if [ $rc -eq 124 ] || [ $rc -eq 137 ] || { [ $rc -ne 0 ] && [ "${cpu:-0}" -ge "$limit" ]; }; then
    verdict=TIMEOUT
  elif [ -z "$status" ]; then
    verdict=NOSTATUS
  else
    verdict=$(echo "$status" | sed -E 's/DONE \(([A-Z]+),.*/\1/')
    [ "$verdict" = PASS ] && [ $rc -ne 0 ] && verdict=ERROR
  fi
  echo "$verdict $(($(date +%s) - start)) ${cpu:-?}" >"$out/$base.result"
}

# Read the known failures, each with the verdict it expects
declare -A known expected
if [ -f "$known_list" ]; then
  while read -r name verdict reason; do
    [[ "${name:-}" =~ ^(#|$) ]] && continue
    [[ $verdict =~ ^[A-Z]+$ ]] || { echo "formal: FAILED, known failure $name has no verdict" && exit 1; }
    expected[$name]=$verdict
    known[$name]=${reason:-listed}
  done <"$known_list"
fi

# Start the runs, at most YSMT_JOBS at a time
mkdir -p "$out"
echo "formal: ${#names[@]} runs, $YSMT_JOBS at a time, limit ${limit} CPU s per process and ${wall_limit} s each"
running=0
for name in "${names[@]}"; do
  base=${name//:/_}
  rm -f "$out/$base.result"
  task=$(task_of "$name")
  if [ ! -f "$(file_of "$name")" ] ||
    { [ -n "$task" ] && ! tasks_of "$(file_of "$name")" | grep -qx "$task"; }; then
    echo "MISSING 0" >"$out/$base.result"
    continue
  fi
  if [ $running -ge "$YSMT_JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
  echo "formal: starting $name ($(describe "$name"))"
  run_one "$name" &
  running=$((running + 1))
done
wait

# Report every run in list order
failed=0 known_failed=0
printf '%-30s %-32s %-8s %-8s %s\n' proof mode status time cpu
for name in "${names[@]}"; do
  base=${name//:/_}
  mode=missing
  [ -f "$(file_of "$name")" ] && mode=$(describe "$name")
  read -r verdict seconds cpu <"$out/$base.result" 2>/dev/null || verdict=NORESULT

  # Fail a bounded run without a cover task of its depth
  if [ "${mode%% *}" = bmc ] && [ "$verdict" = PASS ] && [ -z "$(cover_of "$name")" ]; then
    verdict=NOCOVER
  fi
  printf '%-30s %-32s %-8s %-8s %s\n' "$name" "$mode" "$verdict" "${seconds:-0} s" "${cpu:-?} s"
  if [ "$verdict" = NOCOVER ]; then
    echo "  $(file_of "$name") has no cover task of the same depth"
  elif [ "$verdict" != PASS ]; then
    [ -f "$out/$base.log" ] && tail -n 5 "$out/$base.log" | sed 's/^/  /'
  fi

  # Count a listed failure of the expected verdict apart, and name a listed run
  # that now passes
  if [ "$verdict" = PASS ]; then
    [ -n "${known[$name]:-}" ] && echo "  listed as a known failure, it now passes"
  elif [ -n "${known[$name]:-}" ] && [ "$verdict" = "${expected[$name]}" ]; then
    echo "  known issue: ${known[$name]}"
    known_failed=$((known_failed + 1))
  else
    [ -n "${known[$name]:-}" ] && echo "  not its known failure: expected ${expected[$name]}, seen $verdict"
    failed=$((failed + 1))
  fi
done

[ $known_failed -ne 0 ] && echo "formal: $known_failed known issues"
echo "formal: $((${#names[@]} - failed - known_failed)) passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
