#!/usr/bin/env bash
# Mutant equivalence check
#
# Usage: dv/mutants/equiv.sh <id> <top module> <rtl file>...
# Runs eqy on the given RTL files against a copy of them with row <id> of dv/mutants/table.tsv
# applied, with the same top module on both sides. The row's file must be one of the files. The
# check matches the registers of both sides by name, so a row that changes only registers that no
# output reads can fail it and still be equivalent. A pass is not counted for a row that changes a
# reset value, because such a run has passed a partition whose value differs during reset (M33).
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py

id=$1
top=$2
shift 2
out=$(realpath -m "${MGO_MUTANT_BUILD:-$root/build/mutants}")/equiv/$id

# Look up the row
IFS=$'\t' read -r _ _ _ file line _ _ old new _ _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table") || true
if [[ -z ${file:-} ]]; then
  echo "FAIL equiv: no row $id in dv/mutants/table.tsv"
  exit 1
fi

# Copy the files for both sides and apply the row to the gate side
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
gold=()
gate=()
for path in "$@"; do
  cp "$root/$path" "$out/gold/"
  cp "$root/$path" "$out/gate/"
  gold+=("$out/gold/$(basename "$path")")
  gate+=("$out/gate/$(basename "$path")")
done
if [[ ! -f $out/gate/$(basename "$file") ]]; then
  echo "FAIL equiv: $file of $id is not among the files"
  exit 1
fi
python3 "$mutate" patch "$out/gate/$(basename "$file")" "$line" "$old" "$new" >/dev/null
if diff -q "$out/gold/$(basename "$file")" "$out/gate/$(basename "$file")" >/dev/null; then
  echo "FAIL equiv: row $id changes nothing"
  exit 1
fi

# Write the eqy configuration
cat >"$out/equiv.eqy" <<EOF
[gold]
read_slang ${gold[*]}
prep -top $top

[gate]
read_slang ${gate[*]}
prep -top $top

[strategy sby]
use sby
depth 10
engine smtbmc yices
EOF

# Run eqy, with a short TMPDIR for abc
echo "eqy on $id ($file:$line) with top $top"
TMPDIR=/tmp eqy -f -j 1 -d "$out/work" "$out/equiv.eqy" >"$out/eqy.log" 2>&1 || true
if grep -q 'DONE (PASS' "$out/eqy.log"; then
  echo "PASS equiv: $id proved equivalent, eqy, $(grep -c 'Successfully proved equivalence of partition' "$out/eqy.log") partitions"
else
  echo "FAIL equiv: $id not proved equivalent, see $out/eqy.log"
  grep -m3 -E 'Failed|ERROR' "$out/eqy.log" || true
  exit 1
fi
