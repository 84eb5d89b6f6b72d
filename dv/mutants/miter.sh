#!/usr/bin/env bash
# Mutant miter proof
#
# Usage: dv/mutants/miter.sh [--share <module>]... <id> <engine> <miter file> <rtl file>...
# Proves with SymbiYosys that the unit of row <id> of dv/mutants/table.tsv and a copy of it with the
# row applied give the same outputs from reset on. The miter file instantiates both (the copy's module
# carries the suffix _gate), states the interface's rules as assumptions on the shared inputs and
# asserts the equal outputs and the invariants that the induction needs under MUTANT_<id>. The engine
# is pdr (abc pdr) or induction (smtbmc yices, k-induction to the depth of MGO_MITER_DEPTH, 8 by
# default). Only a pass of the unbounded proof counts. --share renames the mutated side's instances of
# an untouched submodule to <module>_shared, which the miter file defines, so that both sides can use
# one copy of it.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py
timeout_s=${MGO_MITER_TIMEOUT:-600}
depth=${MGO_MITER_DEPTH:-8}

shared=()
while [[ ${1:-} == --share ]]; do
  shared+=("$2")
  shift 2
done
id=$1
engine=$2
miter=$3
shift 3
out=$(realpath -m "${MGO_MUTANT_BUILD:-$root/build/mutants}")/miter/$id
top=$(basename "$miter" .sv)

# Look up the row
IFS=$'\t' read -r _ _ _ file line _ _ old new _ _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table") || true
if [[ -z ${file:-} ]]; then
  echo "FAIL miter: no row $id in dv/mutants/table.tsv"
  exit 1
fi
case $engine in
  pdr) engine_line="abc pdr" ;;
  induction) engine_line="smtbmc yices" ;;
  *)
    echo "FAIL miter: unknown engine $engine"
    exit 1
    ;;
esac

# Copy the files and apply the row to a renamed copy of its own file
rm -rf "$out"
mkdir -p "$out/src"
sources=()
for path in "$@"; do
  cp "$root/$path" "$out/src/"
  sources+=("$(basename "$path")")
done
if [[ ! -f $out/src/$(basename "$file") ]]; then
  echo "FAIL miter: $file of $id is not among the files"
  exit 1
fi
module=$(basename "$file" .sv)
gate=${module}_gate.sv
cp "$root/$file" "$out/src/$gate"
python3 "$mutate" patch "$out/src/$gate" "$line" "$old" "$new" >/dev/null
if diff -q "$root/$file" "$out/src/$gate" >/dev/null; then
  echo "FAIL miter: row $id changes nothing"
  exit 1
fi
sed -i -E "s/^module $module\b/module ${module}_gate/" "$out/src/$gate"
if ! grep -q "^module ${module}_gate\b" "$out/src/$gate"; then
  echo "FAIL miter: no module $module in $file"
  exit 1
fi
for name in "${shared[@]}"; do
  sed -i -E "s/^(\s*)$name(\s+\w+\s*\()/\1${name}_shared\2/" "$out/src/$gate"
  if ! grep -qE "^\s*${name}_shared\s" "$out/src/$gate"; then
    echo "FAIL miter: no instance of $name in $file"
    exit 1
  fi
done
cp "$root/$miter" "$out/src/"

# Write the proof task
{
  echo "[options]"
  echo "mode prove"
  [[ $engine == induction ]] && echo "depth $depth"
  echo
  echo "[engines]"
  echo "$engine_line"
  echo
  echo "[script]"
  echo "read_slang -D FORMAL -D MUTANT_$id --top $top ${sources[*]} $gate $(basename "$miter")"
  echo "prep -top $top"
  echo
  echo "[files]"
  for source in "${sources[@]}" "$gate" "$(basename "$miter")"; do
    echo "src/$source"
  done
} >"$out/miter.sby"

# Run the proof, with a short TMPDIR for abc
echo "miter on $id ($file:$line) with $top, engine $engine_line"
start=$SECONDS
rc=0
(cd "$out" && TMPDIR=/tmp timeout "$timeout_s" sby -f -d work miter.sby >miter.log 2>&1) || rc=$?
seconds=$((SECONDS - start))
if [[ $rc -eq 0 ]] && grep -q 'DONE (PASS' "$out/miter.log"; then
  # Smtbmc tries the induction from the last step backwards, so the length is the depth less the step
  step=$(grep -oE 'Trying induction in step [0-9]+' "$out/miter.log" | tail -n 1 | grep -oE '[0-9]+$' || true)
  echo "PASS miter: $id proved equivalent, $engine_line${step:+, k-induction of length $((depth - step))}," \
    "${seconds} s"
else
  echo "FAIL miter: $id not proved equivalent (exit code $rc, ${seconds} s), see $out/miter.log"
  grep -m3 -E 'Assert failed|FAIL|ERROR|Error' "$out/miter.log" || true
  exit 1
fi
