#!/usr/bin/env bash
# Tabulate unit synthesis results
set -euo pipefail
cd "$(dirname "$0")/.."

table=build/syn/summary.rst
status=0
rows=()

# Collect one row per unit
for unit in "$@"; do
  row=build/syn/$unit/row.txt
  if [ ! -f "$row" ]; then
    rows+=("$unit|not run|not run|no result in build/syn/$unit")
    status=1
    continue
  fi
  IFS='|' read -r name cells slack path <"$row"
  if [ "$slack" = "not run" ]; then
    status=1
  elif [ "$slack" -lt 0 ]; then
    status=1
  fi
  rows+=("$name|$cells|$slack|$path")
done

# Write the table
{
  printf '%-20s  %-8s  %-16s  %s\n' "====================" "========" "================" "================================"
  printf '%-20s  %-8s  %-16s  %s\n' "Unit" "Cells" "Worst slack (ps)" "Critical path"
  printf '%-20s  %-8s  %-16s  %s\n' "====================" "========" "================" "================================"
  for entry in "${rows[@]}"; do
    IFS='|' read -r name cells slack path <<<"$entry"
    printf '%-20s  %-8s  %-16s  %s\n' "$name" "$cells" "$slack" "$path"
  done
  printf '%-20s  %-8s  %-16s  %s\n' "====================" "========" "================" "================================"
} >"$table"
cat "$table"

if [ "$status" -ne 0 ]; then
  echo "synth: FAILED, a unit was not run or misses the 3125 ps clock"
else
  echo "synth: every unit meets the 3125 ps clock"
fi
exit "$status"
