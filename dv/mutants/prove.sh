#!/bin/bash
# Proves one row of mutants.tsv equivalent to the unchanged RTL, with eqy from
# dv/mutants/equiv/ID.eqy or with a SymbiYosys miter from ID.sby. The proof
# reads the unit's own files as gold/ and the same files with the row applied
# as gate/. A miter also gets the mutated file as mutant/NAME_mutant.sv, its
# module renamed the same way. Only a completed proof passes: a missing proof
# file, a failed partition or assertion, an undecided induction, an error or
# the time limit fail.
# Usage: prove.sh ID [WORK_DIR]

set -u
cd "$(dirname "$0")/../.."

id=$1
work=${2:-${BUILD:-build}/mutants}/equiv-$id
limit=${PROOF_TIMEOUT:-600}
if [ -f "dv/mutants/equiv/$id.sby" ]; then
  config=dv/mutants/equiv/$id.sby
  limit=${PROOF_TIMEOUT:-1800}
else
  config=dv/mutants/equiv/$id.eqy
fi

[ -f "$config" ] || { echo "$id: no proof in $config"; exit 1; }
row=$(awk -F '\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "$id: not in the table"; exit 1; }
IFS=$'\t' read -r _ file line old new _ _ <<< "$row"

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate" "$work/mutated/$(dirname "$file")"
cp rtl/pkg/gdf_pkg.sv "$(dirname "$file")"/*.sv "$work/gold/"
cp "$work"/gold/*.sv "$work/gate/"
cp "$file" "$work/mutated/$file"
python3 dv/mutants/apply.py "$work/mutated" "$file" "$line" "$old" "$new" > "$work/apply.log" 2>&1 || {
  echo "$id: line gone"
  exit 1
}
cp "$work/mutated/$file" "$work/gate/"
cp "$config" "$work/"

# MITER
if [ "${config##*.}" = sby ]; then
  module=$(basename "$file" .sv)
  mkdir -p "$work/mutant"
  sed "s/^module $module\b/module ${module}_mutant/" "$work/mutated/$file" > "$work/mutant/${module}_mutant.sv"
  cp dv/mutants/equiv/"$id"_*.sv "$work/"
  (cd "$work" && timeout --kill-after=10 "$limit" sby -f "$id.sby") > "$work/sby.log" 2>&1
  code=$?
  if [ "$code" -eq 0 ] && [ "$(cut -d ' ' -f 1 "$work/$id/status" 2>/dev/null)" = PASS ]; then
    echo "$id: proved equivalent, $(grep -oE 'successful proof by [a-z-]+' "$work/sby.log" | tail -n 1)"
    grep -E 'summary: Elapsed' "$work/sby.log" | sed 's/^.*summary: /  /'
    exit 0
  fi
  echo "$id: not proved (exit $code), see $work/sby.log"
  grep -E 'failed assertion|Assert failed|ERROR|TIMEOUT|UNKNOWN' "$work/sby.log" | head -n 5 | sed 's/^/  /'
  exit 1
fi

# EQUIVALENCE BY PARTITIONS
(cd "$work" && timeout --kill-after=10 "$limit" eqy -f "$id.eqy") > "$work/eqy.log" 2>&1
code=$?
if [ "$code" -eq 0 ] && grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo "$id: proved equivalent"
  exit 0
fi
echo "$id: not proved (exit $code), see $work/eqy.log"
grep -E 'Failed to prove|ERROR' "$work/eqy.log" | head -n 5 | sed 's/^/  /'
exit 1
