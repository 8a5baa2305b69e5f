#!/usr/bin/env bash
# Search the age guard's choice rule for every limit
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/rename/age_guard
search_last=${YSMT_AGE_SEARCH_LAST:-24}
status=0

# Check the compiler
if ! command -v gcc >/dev/null; then
  echo "age guard: gcc not found, FAILED"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

# Build the search
echo "age guard: building the search"
if ! gcc -std=c11 -O2 -Wall -Wextra -Werror -o "$out/search" dv/unit/rename/age_guard_search.c \
  >"$out/build.log" 2>&1; then
  echo "age guard: build FAILED, see $out/build.log"
  exit 1
fi

# Search every limit from reset, four threads only up to the last limit that runs in seconds
run_search() {
  local threads=$1 first=$2 last=$3 mode=$4 log="$out/search_$1_$4.log" modes="static mode"
  [ "$mode" = any ] && modes="either mode"
  echo "age guard: searching $threads threads, limits $first to $last, $modes"
  if ! "$out/search" "$threads" "$first" "$last" "$mode" >"$log" 2>&1; then
    echo "age guard: search FAILED, see $log"
    grep -v ' holds in ' "$log" | head -n 8
    status=1
  fi
  if [ "$(grep -c ' holds in ' "$log")" -ne $((last - first + 1)) ]; then
    echo "age guard: search of $threads threads, $modes, did not report every limit"
    status=1
  fi
  tail -n 1 "$log"
}

run_search 4 1 255 static
run_search 2 1 255 static
run_search 2 1 255 any
run_search 4 1 "$search_last" any

if [ $status -eq 0 ]; then
  echo "age guard: passed"
else
  echo "age guard: FAILED"
fi
exit $status
