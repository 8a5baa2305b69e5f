#!/usr/bin/env bash
# Draw of mutant lines and faults into the mutant table
set -euo pipefail
cd "$(dirname "$0")/.."
export LC_ALL=C
count=${1:-30} draw=${2:-first}
shift $(($# < 2 ? $# : 2))
table=dv/mutants/mutants.tsv
operators="invert swap offbyone drop stuck"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
fail() { echo "mutants_draw: $1" && exit 1; }

# Give a reproducible byte stream for shuf, keyed by a name
stream() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"ysmt-mutants-$1" </dev/zero 2>/dev/null
}

# Pass the candidates of stdin whose file and line were not drawn yet
undrawn() {
  awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($1 "\t" $2) in taken)' "$work/drawn.tsv" -
}

# List every mutable line of the engine's units, and of the load-store unit's
# when a draw names its files, so that a draw by count takes engine lines only
mapfile -t files < <(ls rtl/*.sv | grep -v 'rtl/ysmt_pkg\.sv$')
[ $# -eq 0 ] || mapfile -t -O ${#files[@]} files < <(ls rtl/lsu/*.sv | grep -v 'rtl/lsu/ysmt_lsu_pkg\.sv$')
perl scripts/mutants_candidates.pl "${files[@]}" >"$work/candidates.tsv"
echo "mutants_draw: $(cut -f1,2 "$work/candidates.tsv" | sort -u | wc -l) mutable lines in ${#files[@]} units"

# Leave out the lines that an earlier draw took
next_id=1
: >"$work/taken.tsv"
if [ -f "$table" ]; then
  [ "$draw" != first ] || fail "$table exists, a later draw needs its own name"
  ! grep -q "^#draw $draw$" "$table" || fail "draw $draw is already in $table"
  last=$(awk -F'\t' '!/^(#|id\t)/ {print $1}' "$table" | sed 's/^m//' | sort -n | tail -n 1)
  next_id=$((10#${last:-0} + 1))
  awk -F'\t' '!/^(#|id\t)/ {print $2 "\t" $5}' "$table" >"$work/taken.tsv"
fi
awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($1 "\t" $5) in taken)' \
  "$work/taken.tsv" "$work/candidates.tsv" >"$work/open.tsv"

# Draw half of the lines from control logic and half from data
[ $((count % 2)) -eq 0 ] || fail "COUNT must be even"
: >"$work/drawn.tsv"
if [ $# -eq 0 ]; then
  # Give every operator the same number of lines, and the rows left over when
  # COUNT is not a multiple of ten to operators drawn from the draw's own stream
  for kind in control data; do
    extra=" $(printf '%s\n' $operators | shuf -n $(((count / 2) % 5)) --random-source=<(stream "$draw-$kind-operators") |
      tr '\n' ' ')"
    for operator in $operators; do
      wanted=$((count / 10))
      [[ $extra == *" $operator "* ]] && wanted=$((wanted + 1))
      [ "$wanted" -gt 0 ] || continue
      awk -F'\t' -v kind="$kind" -v operator="$operator" '$3 == kind && $4 == operator' "$work/open.tsv" |
        sort -t$'\t' -k1,1 -k2,2n | undrawn |
        shuf -n "$wanted" --random-source=<(stream "$draw-$kind-$operator") >>"$work/drawn.tsv"
    done
  done
else
  # Give half of the rows of each file to each kind, and the odd rows of the
  # files their kinds from the draw's stream, half of them control
  total=0
  : >"$work/odd.txt"
  : >"$work/slots.txt"
  for quota in "$@"; do
    file=${quota%:*} rows=${quota##*:}
    [ -f "$file" ] && [[ $rows =~ ^[1-9][0-9]*$ ]] || fail "$quota is not FILE:ROWS of an RTL file"
    total=$((total + rows))
    for ((index = 0; index < rows / 2; index++)); do
      printf '%s\tcontrol\n%s\tdata\n' "$file" "$file" >>"$work/slots.txt"
    done
    [ $((rows % 2)) -eq 0 ] || echo "$file" >>"$work/odd.txt"
  done
  [ "$total" -eq "$count" ] || fail "the rows of the files add up to $total, not $count"
  shuf --random-source=<(stream "$draw-kinds") "$work/odd.txt" |
    awk -v half=$(($(wc -l <"$work/odd.txt") / 2)) '{print $0 "\t" (NR <= half ? "control" : "data")}' >>"$work/slots.txt"

  # Pick an operator that has an open line, then the line
  slot=0
  while IFS=$'\t' read -r file kind; do
    slot=$((slot + 1))
    awk -F'\t' -v file="$file" -v kind="$kind" '$1 == file && $3 == kind' "$work/open.tsv" | undrawn |
      sort -t$'\t' -k2,2n -k4,4 >"$work/slot.tsv"
    operator=$(for name in $operators; do
      cut -f4 "$work/slot.tsv" | grep -qx "$name" && echo "$name"
    done | shuf -n 1 --random-source=<(stream "$draw-$slot-operator"))
    [ -n "$operator" ] || fail "no open $kind line in $file"
    awk -F'\t' -v operator="$operator" '$4 == operator' "$work/slot.tsv" |
      shuf -n 1 --random-source=<(stream "$draw-$slot-line") >>"$work/drawn.tsv"
  done <"$work/slots.txt"
fi
[ "$(wc -l <"$work/drawn.tsv")" -eq "$count" ] || fail "fewer than $count open lines"

# Append the rows, each with the test of its unit
if [ ! -f "$table" ]; then
  mkdir -p "$(dirname "$table")"
  echo "# Mutant table: deliberate one-line test bugs, drawn by scripts/mutants_draw.sh and applied to copies of the tree by scripts/mutants.sh" >"$table"
  printf 'id\tfile\tline\tkind\told\tnew\toperator\ttest\tstatus\treason\n' >>"$table"
fi
echo "#draw $draw" >>"$table"
id=$next_id
while IFS=$'\t' read -r file line kind operator old new; do
  case $(basename "$file" .sv) in
    ysmt_free_list) test=unit:free_list ;;
    ysmt_rename | ysmt_map_table | ysmt_busy_table | ysmt_checkpoint | ysmt_ram_1r1w | ysmt_dispatch | \
      ysmt_rename_dispatch | ysmt_partition) test=unit:rename ;;
    ysmt_rob | ysmt_rob_commit | ysmt_recovery | ysmt_retire | ysmt_commit_recovery) test=unit:rob ;;
    ysmt_issue_queue | ysmt_select | ysmt_wakeup | ysmt_issue_stage | ysmt_schedule | ysmt_replay) test=unit:issue_queue ;;
    ysmt_regs) test=unit:regs ;;
    ysmt_engine) test=top:mt4_random ;;
    ysmt_lsu_alloc) test=lsu:random_mispredicts ;;
    ysmt_lsu_load_queue) test=lsu:target_progress ;;
    ysmt_lsu_store_queue) test=lsu:target_hit_forward_latency ;;
    ysmt_lsu_load_pipe) test=lsu:err_misaligned ;;
    ysmt_lsu_store_pipe) test=lsu:l1_careful_load_before_store ;;
    ysmt_lsu_drain) test=lsu:l8_drain_subword ;;
    *) fail "unknown unit $file" ;;
  esac
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\t\n' "$id" "$file" "$line" "$kind" "$old" "$new" "$operator" "$test" >>"$table"
  echo "mutants_draw: $(printf 'm%02d' "$id") $file:$line $kind $operator"
  id=$((id + 1))
done <"$work/drawn.tsv"
echo "mutants_draw: $count rows added to $table"
