#!/usr/bin/env bash
# Run the formal proofs
#
# Usage: scripts/formal.sh [NAME...]
#
# Every formal/NAME.sby is one proof. Proofs run side by side in YSMT_JOBS
# slots, each under a wall-clock limit of FORMAL_TIMEOUT seconds. The table
# gives the wall-clock time and the process time that sby reports. Only PASS
# counts. A failed or undecided proof, a time-out, a missing tool or a status
# line that cannot be read fails the run.
set -uo pipefail
cd "$(dirname "$0")/.."

if [ -z "${YSMT_JOBS:-}" ]; then
  YSMT_JOBS=$(nproc 2>/dev/null || echo 2)
fi
limit=${FORMAL_TIMEOUT:-1200}
out=build/formal

# Check the tools
missing=0
for tool in sby yosys yosys-abc yices-smt2 bitwuzla boolector timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool not found"
    missing=1
  fi
done
if [ $missing -ne 0 ]; then
  echo "formal: FAILED, tools missing"
  exit 1
fi

# Collect the proofs
names=()
if [ $# -gt 0 ]; then
  names=("$@")
else
  for file in formal/*.sby; do
    [ -f "$file" ] && names+=("$(basename "$file" .sby)")
  done
fi
if [ ${#names[@]} -eq 0 ]; then
  echo "formal: FAILED, no proofs in formal/"
  exit 1
fi

# Describe the mode of one proof from its options and engine
describe() {
  local file=$1 mode depth engine
  mode=$(awk '/^\[options\]/ {s = 1; next} /^\[/ {s = 0} s && $1 == "mode" {print $2}' "$file")
  depth=$(awk '/^\[options\]/ {s = 1; next} /^\[/ {s = 0} s && $1 == "depth" {print $2}' "$file")
  engine=$(awk '/^\[engines\]/ {s = 1; next} /^\[/ {s = 0} s && NF {print $1, $2; exit}' "$file")
  depth=${depth:-20}
  case "$mode" in
    bmc) echo "bmc depth $depth" ;;
    prove)
      if [ "${engine%% *}" = abc ]; then
        echo "prove by ${engine#* }"
      else
        echo "prove by induction depth $depth"
      fi
      ;;
    cover) echo "cover depth $depth" ;;
    *) echo "unknown mode '$mode'" ;;
  esac
}

# Run one proof and write its result line
run_one() {
  local name=$1 file=formal/$1.sby dir=$out/$1 start status rc verdict cpu
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$out"
  (cd formal && timeout -k 10 "$limit" nice -n 5 sby -f -d "../$dir" "$name.sby") >"$out/$name.log" 2>&1
  rc=$?
  status=$(grep -Eo 'DONE \([A-Z]+, rc=[0-9]+\)' "$out/$name.log" | tail -n 1)
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    verdict=TIMEOUT
  elif [ -z "$status" ]; then
    verdict=NOSTATUS
  else
    verdict=$(echo "$status" | sed -E 's/DONE \(([A-Z]+),.*/\1/')
    [ "$verdict" = PASS ] && [ $rc -ne 0 ] && verdict=ERROR
  fi
  cpu=$(grep -Eo 'Elapsed process time .*\(([0-9]+)\)' "$out/$name.log" | grep -Eo '[0-9]+\)$' | tr -d ')')
  echo "$verdict $(($(date +%s) - start)) ${cpu:-?}" >"$out/$name.result"
}

# Start the proofs, at most YSMT_JOBS at a time
mkdir -p "$out"
echo "formal: ${#names[@]} proofs, $YSMT_JOBS at a time, limit ${limit} s each"
running=0
for name in "${names[@]}"; do
  rm -f "$out/$name.result"
  if [ ! -f "formal/$name.sby" ]; then
    echo "MISSING 0" >"$out/$name.result"
    continue
  fi
  if [ $running -ge "$YSMT_JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
  echo "formal: starting $name ($(describe "formal/$name.sby"))"
  run_one "$name" &
  running=$((running + 1))
done
wait

# Report every proof in list order
failed=0
printf '%-28s %-32s %-8s %-8s %s\n' proof mode status time cpu
for name in "${names[@]}"; do
  mode=missing
  [ -f "formal/$name.sby" ] && mode=$(describe "formal/$name.sby")
  read -r verdict seconds cpu <"$out/$name.result" 2>/dev/null || verdict=NORESULT
  printf '%-28s %-32s %-8s %-8s %s\n' "$name" "$mode" "$verdict" "${seconds:-0} s" "${cpu:-?} s"
  if [ "$verdict" != PASS ]; then
    failed=$((failed + 1))
    [ -f "$out/$name.log" ] && tail -n 5 "$out/$name.log" | sed 's/^/  /'
  fi
done

echo "formal: $((${#names[@]} - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
