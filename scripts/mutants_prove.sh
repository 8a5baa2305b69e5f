#!/usr/bin/env bash
# Equivalence proof of one row of the mutant table
set -uo pipefail
cd "$(dirname "$0")/.."
id=${1:?usage: scripts/mutants_prove.sh ID}
out=build/mutants/eqy_$id
IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "${file:-}" ] || { echo "mutants_prove: no row $id in dv/mutants/mutants.tsv"; exit 1; }
module=$(basename "$file" .sv)

# Take the design as gold and the design with the mutant as gate
rm -rf "$out"
mkdir -p "$out"
cp "$file" "$out/gold.sv"
found=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' "$file" | grep -nxF -- "$old" | cut -d: -f1)
[ "$(grep -c . <<<"$found")" -eq 1 ] || { echo "mutants_prove: $id: old text not found exactly once in $file"; exit 1; }
indent=$(sed -n "${found}p" "$file" | sed -E 's/^([[:space:]]*).*/\1/')
NEW_LINE="$indent$new" LINE_NUMBER=$found perl -pe '$_ = "$ENV{NEW_LINE}\n" if $. == $ENV{LINE_NUMBER}' "$file" >"$out/gate.sv"
echo "mutants_prove: $id changes $file line $found (drawn at line $line)"

# Elaborate both sides as in synthesis and match them partition by partition,
# by Yosys SAT induction first and by sby where it does not decide
for side in gold gate; do
  printf '[%s]\nread_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/ysmt_pkg.sv %s.sv --top %s\nprep -top %s\n\n' \
    "$side" "$side" "$module" "$module"
done >"$out/$id.eqy"
printf '[strategy simple]\nuse sat\ndepth 5\n\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' >>"$out/$id.eqy"
echo "mutants_prove: running eqy in $out"
(cd "$out" && eqy -j "${EQY_JOBS:-2}" -f "$id.eqy" >eqy.log 2>&1)
status=$?
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$out/eqy.log"; then
  echo "mutants_prove: $id is equivalent, $(grep -c "Proved equivalence of partition" "$out/eqy.log") partitions proved"
  exit 0
fi
echo "mutants_prove: $id not proved equivalent (eqy exit $status), see $out/eqy.log"
exit 1
