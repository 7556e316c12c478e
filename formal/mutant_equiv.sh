#!/usr/bin/env bash
# usage: mutant_equiv.sh ID [OUT]
# Proves the mutant of row ID of dv/mutants/table.tsv equivalent to the design
# with eqy, on the harness formal/equiv/ID.eqy names. Exit 0 only on a proof.
set -u
cd "$(dirname "$0")/.." || exit 2
root=$PWD
. dv/mutants/locate.sh

id=${1:-}
out=${2:-build/equiv}/$id
table=dv/mutants/table.tsv
config=formal/equiv/$id.eqy

if [ -z "$id" ]; then
  echo "usage: mutant_equiv.sh ID [OUT]"
  exit 2
fi
for need in "$table" "$config"; do
  if [ ! -f "$need" ]; then
    echo "mutant_equiv: $need is missing"
    exit 1
  fi
done
if ! command -v eqy > /dev/null; then
  echo "mutant_equiv: eqy not found"
  exit 1
fi

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutant_equiv: no row $id in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line old new _ <<< "$row"
at=$(locate "$file" "$line" "$old" "$(drawn_at "$table" "$id")")
case "$at" in
  gone*)
    echo "mutant_equiv: $id: line gone, the text is on ${at#gone } lines of $file"
    exit 1 ;;
esac
[ "$at" = "$line" ] || echo "mutant_equiv: $id: text moved from line $line to $at"

# gold reads rtl/, gate a copy with the row applied
rm -rf "$out"
mkdir -p "$out/gate"
cp -r rtl "$out/gate/rtl"
apply_row "$file" "$at" "$new" "$out/gate/$file"
if cmp -s "$file" "$out/gate/$file"; then
  echo "mutant_equiv: $id: applying the row changed nothing"
  exit 1
fi

sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$root/$out/gate|g" -e "s|@ROOT@|$root|g" \
  "$config" > "$out/$id.eqy"

echo "mutant_equiv: $id: $file:$at, log in $out/eqy.log"
(cd "$out" && TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-3600}" eqy -j "${EQUIV_JOBS:-2}" -f "$id.eqy" -d work) > "$out/eqy.log" 2>&1
status=$?
grep -E "PASS|FAIL|ERROR|Could not prove|[Pp]roved equivalence of partition" "$out/eqy.log" | tail -n 5
if [ $status -eq 124 ]; then
  echo "mutant_equiv: $id: timed out, not proved"
  exit 1
fi
if [ $status -ne 0 ] || ! grep -q "Successfully proved designs equivalent" "$out/eqy.log"; then
  echo "mutant_equiv: $id: not proved (exit $status)"
  exit 1
fi
echo "mutant_equiv: $id: proved equivalent"
