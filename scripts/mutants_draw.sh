#!/usr/bin/env bash
# Draw mutant lines and faults into the mutant table
#
# Usage: scripts/mutants_draw.sh [COUNT [DRAW]]
# The first draw writes dv/mutants/mutants.tsv. A later draw needs its own
# DRAW name and only appends rows on lines that are not in the table yet.
set -euo pipefail
cd "$(dirname "$0")/.."
export LC_ALL=C

count=${1:-30}
draw=${2:-first}
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Reproducible byte stream for shuf, keyed by a name
stream() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"ysmt-mutants-$1" </dev/zero 2>/dev/null
}

# Test and CI set of each unit
unit_test() {
  case $1 in
    ysmt_free_list) echo "unit:free_list ci" ;;
    ysmt_rename | ysmt_map_table | ysmt_busy_table | ysmt_checkpoint | ysmt_ram_1r1w) echo "unit:rename ci" ;;
    ysmt_dispatch | ysmt_rename_dispatch) echo "unit:rename after:dispatch" ;;
    ysmt_rob | ysmt_rob_commit) echo "unit:rob ci" ;;
    ysmt_recovery | ysmt_retire | ysmt_commit_recovery) echo "unit:rob after:commit_recovery" ;;
    ysmt_issue_queue | ysmt_select | ysmt_wakeup | ysmt_issue_stage | ysmt_schedule | ysmt_replay) echo "unit:issue_queue ci" ;;
    ysmt_partition) echo "unit:rename ci" ;;
    ysmt_regs) echo "unit:regs ci" ;;
    ysmt_engine) echo "top:mt4_random after:engine" ;;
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

# Draw half of the lines from control logic and half from data, with the
# same number of lines for every operator. The rows left over when COUNT is
# not a multiple of ten go to operators drawn from the draw's own stream.
if [ $((count % 2)) -ne 0 ]; then
  echo "mutants_draw: COUNT must be even"
  exit 1
fi
per_pair=$((count / 10))
extra=$(((count / 2) % 5))
: >"$work/drawn.tsv"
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
if [ "$(wc -l <"$work/drawn.tsv")" -ne "$count" ]; then
  echo "mutants_draw: fewer than $count open lines"
  exit 1
fi

# Append the rows
mkdir -p "$(dirname "$table")"
if [ ! -f "$table" ]; then
  {
    echo "# Mutant table, drawn by scripts/mutants_draw.sh and run by scripts/mutants.sh"
    printf 'id\tfile\tline\tkind\told\tnew\toperator\ttest\tset\tstatus\treason\n'
  } >"$table"
fi
echo "#draw $draw" >>"$table"
id=$next_id
while IFS=$'\t' read -r file line kind operator old new; do
  name=$(printf 'm%02d' "$id")
  read -r test set <<<"$(unit_test "$(basename "$file" .sv)")"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$file" "$line" "$kind" "$old" "$new" \
    "$operator" "$test" "$set" drawn "" >>"$table"
  echo "mutants_draw: $name $file:$line $kind $operator"
  id=$((id + 1))
done <"$work/drawn.tsv"
echo "mutants_draw: $count rows added to $table"
