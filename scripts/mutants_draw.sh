#!/usr/bin/env bash
# Draw mutant lines and faults into the mutant table
#
# Usage: scripts/mutants_draw.sh [COUNT [DRAW [FILE:ROWS ...]]]
# The first draw writes dv/mutants/mutants.tsv. A later draw needs its own
# DRAW name and only appends rows on lines that are not in the table yet.
# FILE:ROWS draws the given number of rows from each named file instead.
set -euo pipefail
cd "$(dirname "$0")/.."
export LC_ALL=C

count=${1:-30}
draw=${2:-first}
shift $(($# < 2 ? $# : 2))
quotas=("$@")
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Reproducible byte stream for shuf, keyed by a name
stream() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"ysmt-mutants-$1" </dev/zero 2>/dev/null
}

# Test of each unit
unit_test() {
  case $1 in
    ysmt_free_list) echo "unit:free_list" ;;
    ysmt_rename | ysmt_map_table | ysmt_busy_table | ysmt_checkpoint | ysmt_ram_1r1w) echo "unit:rename" ;;
    ysmt_dispatch | ysmt_rename_dispatch | ysmt_partition) echo "unit:rename" ;;
    ysmt_rob | ysmt_rob_commit | ysmt_recovery | ysmt_retire | ysmt_commit_recovery) echo "unit:rob" ;;
    ysmt_issue_queue | ysmt_select | ysmt_wakeup | ysmt_issue_stage | ysmt_schedule | ysmt_replay) echo "unit:issue_queue" ;;
    ysmt_regs) echo "unit:regs" ;;
    ysmt_engine) echo "top:mt4_random" ;;
    *) echo "unknown unit $1" >&2 && exit 1 ;;
  esac
}

# List every mutable line of the units
mapfile -t files < <(ls rtl/*.sv | grep -v 'rtl/ysmt_pkg\.sv$')
perl scripts/mutants_candidates.pl "${files[@]}" >"$work/candidates.tsv"
echo "mutants_draw: $(cut -f1,2 "$work/candidates.tsv" | sort -u | wc -l) mutable lines in ${#files[@]} units"

# Leave out the lines that an earlier draw took
next_id=1
if [ -f "$table" ]; then
  if [ "$draw" = first ]; then
    echo "mutants_draw: $table exists, a later draw needs its own name"
    exit 1
  fi
  if grep -q "^#draw $draw$" "$table"; then
    echo "mutants_draw: draw $draw is already in $table"
    exit 1
  fi
  last=$(awk -F'\t' '!/^(#|id\t)/ {print $1}' "$table" | sed 's/^m//' | sort -n | tail -n 1)
  next_id=$((10#${last:-0} + 1))
  awk -F'\t' '!/^(#|id\t)/ {print $2 "\t" $5}' "$table" >"$work/taken.tsv"
else
  : >"$work/taken.tsv"
fi
awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($1 "\t" $5) in taken)' \
  "$work/taken.tsv" "$work/candidates.tsv" >"$work/open.tsv"

# Draw half of the lines from control logic and half from data
if [ $((count % 2)) -ne 0 ]; then
  echo "mutants_draw: COUNT must be even"
  exit 1
fi
: >"$work/drawn.tsv"
if [ ${#quotas[@]} -eq 0 ]; then
  # Same number of lines for every operator. The rows left over when COUNT is
  # not a multiple of ten go to operators drawn from the draw's own stream.
  per_pair=$((count / 10))
  extra=$(((count / 2) % 5))
  for kind in control data; do
    extra_operators=" $(printf '%s\n' invert swap offbyone drop stuck |
      shuf -n "$extra" --random-source=<(stream "$draw-$kind-operators") | tr '\n' ' ')"
    for operator in invert swap offbyone drop stuck; do
      lines_wanted=$per_pair
      [[ $extra_operators == *" $operator "* ]] && lines_wanted=$((per_pair + 1))
      [ "$lines_wanted" -eq 0 ] && continue
      awk -F'\t' -v kind="$kind" -v operator="$operator" '$3 == kind && $4 == operator' "$work/open.tsv" |
        sort -t$'\t' -k1,1 -k2,2n |
        awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($1 "\t" $2) in taken)' \
          "$work/drawn.tsv" - |
        shuf -n "$lines_wanted" --random-source=<(stream "$draw-$kind-$operator") >>"$work/drawn.tsv"
    done
  done
else
  # Each file gives half of its rows to each kind. The odd rows of the files
  # take their kinds from the draw's stream, half of them control.
  : >"$work/slots.txt"
  : >"$work/odd.txt"
  total=0
  for quota in "${quotas[@]}"; do
    file=${quota%:*}
    rows=${quota##*:}
    if [ ! -f "$file" ] || ! [[ $rows =~ ^[1-9][0-9]*$ ]]; then
      echo "mutants_draw: $quota is not FILE:ROWS of an RTL file"
      exit 1
    fi
    total=$((total + rows))
    for ((index = 0; index < rows / 2; index++)); do
      printf '%s\tcontrol\n%s\tdata\n' "$file" "$file" >>"$work/slots.txt"
    done
    [ $((rows % 2)) -eq 1 ] && echo "$file" >>"$work/odd.txt"
  done
  if [ "$total" -ne "$count" ]; then
    echo "mutants_draw: the rows of the files add up to $total, not $count"
    exit 1
  fi
  odd_count=$(wc -l <"$work/odd.txt")
  shuf --random-source=<(stream "$draw-kinds") "$work/odd.txt" |
    awk -v half=$((odd_count / 2)) '{print $0 "\t" (NR <= half ? "control" : "data")}' >>"$work/slots.txt"

  # Pick an operator that has an open line, then the line
  slot=0
  while IFS=$'\t' read -r file kind; do
    slot=$((slot + 1))
    awk -F'\t' -v file="$file" -v kind="$kind" '$1 == file && $3 == kind' "$work/open.tsv" |
      awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($1 "\t" $2) in taken)' \
        "$work/drawn.tsv" - | sort -t$'\t' -k2,2n -k4,4 >"$work/slot.tsv"
    operator=$(for name in invert swap offbyone drop stuck; do
      awk -F'\t' -v operator="$name" '$4 == operator {found = 1} END {exit !found}' "$work/slot.tsv" &&
        echo "$name"
    done | shuf -n 1 --random-source=<(stream "$draw-$slot-operator"))
    if [ -z "$operator" ]; then
      echo "mutants_draw: no open $kind line in $file"
      exit 1
    fi
    awk -F'\t' -v operator="$operator" '$4 == operator' "$work/slot.tsv" |
      shuf -n 1 --random-source=<(stream "$draw-$slot-line") >>"$work/drawn.tsv"
  done <"$work/slots.txt"
fi
if [ "$(wc -l <"$work/drawn.tsv")" -ne "$count" ]; then
  echo "mutants_draw: fewer than $count open lines"
  exit 1
fi

# Append the rows
mkdir -p "$(dirname "$table")"
if [ ! -f "$table" ]; then
  {
    echo "# Mutant table: deliberate one-line test bugs, drawn by scripts/mutants_draw.sh and applied to copies of the tree by scripts/mutants.sh"
    printf 'id\tfile\tline\tkind\told\tnew\toperator\ttest\tstatus\treason\n'
  } >"$table"
fi
echo "#draw $draw" >>"$table"
id=$next_id
while IFS=$'\t' read -r file line kind operator old new; do
  name=$(printf 'm%02d' "$id")
  test=$(unit_test "$(basename "$file" .sv)")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$file" "$line" "$kind" "$old" "$new" \
    "$operator" "$test" drawn "" >>"$table"
  echo "mutants_draw: $name $file:$line $kind $operator"
  id=$((id + 1))
done <"$work/drawn.tsv"
echo "mutants_draw: $count rows added to $table"
