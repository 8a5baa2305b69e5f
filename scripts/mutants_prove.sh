#!/usr/bin/env bash
# Prove a mutant of the mutant table equivalent to the design with eqy
#
# Usage: scripts/mutants_prove.sh ID
set -uo pipefail
cd "$(dirname "$0")/.."

id=${1:?usage: scripts/mutants_prove.sh ID}
table=dv/mutants/mutants.tsv
out=build/mutants/eqy_$id

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutants_prove: no row $id in $table"
  exit 1
fi
IFS=$'\t' read -r _ file line _ old new _ <<<"$row"
module=$(basename "$file" .sv)

# Gold is the design, gate the design with the mutant
rm -rf "$out"
mkdir -p "$out"
cp "$file" "$out/gold.sv"
found=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' "$file" | grep -nxF -- "$old" | cut -d: -f1)
if [ "$(echo "$found" | grep -c .)" -ne 1 ]; then
  echo "mutants_prove: $id: old text not found exactly once in $file"
  exit 1
fi
indent=$(sed -n "${found}p" "$file" | sed -E 's/^([[:space:]]*).*/\1/')
NEW_LINE="$indent$new" LINE_NUMBER=$found perl -pe \
  '$_ = "$ENV{NEW_LINE}\n" if $. == $ENV{LINE_NUMBER}' "$file" >"$out/gate.sv"
echo "mutants_prove: $id changes $file line $found (drawn at line $line)"

# Both sides are elaborated as in synthesis and matched partition by partition
for side in gold gate; do
  cat <<EOF
[$side]
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/ysmt_pkg.sv $side.sv --top $module
prep -top $module

EOF
done >"$out/$id.eqy"
cat >>"$out/$id.eqy" <<EOF
[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF

echo "mutants_prove: running eqy in $out"
(cd "$out" && eqy -j "${EQY_JOBS:-2}" -f "$id.eqy" >eqy.log 2>&1)
status=$?
proved=$(grep -c "Proved equivalence of partition" "$out/eqy.log")
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$out/eqy.log"; then
  echo "mutants_prove: $id is equivalent, $proved partitions proved"
  exit 0
fi
echo "mutants_prove: $id not proved equivalent (eqy exit $status), see $out/eqy.log"
exit 1
