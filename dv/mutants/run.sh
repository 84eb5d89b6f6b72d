#!/usr/bin/env bash
# Mutant runner
#
# Usage: dv/mutants/run.sh [--record] [id...]
# Applies each row of dv/mutants/table.tsv to its own copy of rtl/ and runs the row's unit test on
# the copy. A failing check or the testbench's cycle watchdog kills a mutant. A build error, a
# wall-clock time-out or a crash does not. --record writes the results into the table.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py
out=$(realpath -m "${MGO_MUTANT_BUILD:-$root/build/mutants}")
jobs=${MGO_MUTANT_JOBS:-$(nproc)}
timeout_s=${MGO_MUTANT_TIMEOUT:-300}
max_waivers=2

# Run one row on its own copy
run_row() {
  local id=$1 unit class file line op test old new waiver result copy log first
  IFS=$'\t' read -r id unit class file line op test old new waiver result \
    < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  copy=$out/$id/repo
  rm -rf "${out:?}/$id"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -c . | tar -C "$copy" -x

  # Apply the fault by its old text, the line number being a hint
  if ! python3 "$mutate" patch "$copy/$file" "$line" "$old" "$new" >"$out/$id/patch.log" 2>&1; then
    echo "gone" >"$out/$id/verdict"
    return 0
  fi
  if ! diff -q "$root/$file" "$copy/$file" >/dev/null; then
    diff "$root/$file" "$copy/$file" >"$out/$id/patch.diff" || true
  fi

  MGO_TEST_BUILD=$out/$id/build MGO_BUILD_JOBS=1 MGO_TEST_JOBS=1 MGO_TEST_TIMEOUT=$timeout_s \
    "$copy/dv/run_tests.sh" "$test" >"$out/$id/test.log" 2>&1 || true

  # Classify the outcome from the runs' own logs
  if [[ ! -x $out/$id/build/$test/obj/sim ]]; then
    echo "no build" >"$out/$id/verdict"
    return 0
  fi
  first=$(cat "$out/$id/build/$test"/*/sim.log "$out/$id/build/$test"/*/check.log 2>/dev/null |
    grep -m1 -E '^FAIL|%Error: .*Assertion failed|%Error: .*mgo_\w+_chk' || true)
  if [[ -n $first ]]; then
    echo "killed ${first:0:120}" >"$out/$id/verdict"
  elif grep -qs 'wall-clock timeout' "$out/$id/build/$test"/*.result; then
    echo "survived, wall-clock time-out" >"$out/$id/verdict"
  elif grep -qsv '^PASS' "$out/$id/build/$test"/*.result; then
    echo "survived, $(grep -hv '^PASS' "$out/$id/build/$test"/*.result | head -n 1)" >"$out/$id/verdict"
  else
    echo "survived" >"$out/$id/verdict"
  fi
}

if [[ ${1:-} == --row ]]; then
  run_row "$2"
  exit 0
fi

record=0
if [[ ${1:-} == --record ]]; then
  record=1
  shift
fi

# Select rows
if [[ ! -f $table ]]; then
  echo "no mutant table at dv/mutants/table.tsv"
  exit 1
fi
mapfile -t ids < <(awk -F'\t' '/^M[0-9]/ { print $1 }' "$table")
if [[ $# -gt 0 ]]; then
  ids=("$@")
fi
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "no rows in dv/mutants/table.tsv"
  exit 1
fi

# Run the rows in parallel
mkdir -p "$out"
echo "running ${#ids[@]} mutant(s), $jobs at a time, time-out ${timeout_s} s per run"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$0" --row {}

# Report one line per row
killed=0
survived=0
waived=0
broken=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit class file line op test old new waiver _ \
    < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "no result")
  case $verdict in
    killed*)
      killed=$((killed + 1))
      status=killed
      ;;
    survived*)
      if [[ $waiver != - ]]; then
        waived=$((waived + 1))
        status=waived
      else
        survived=$((survived + 1))
        status=SURVIVED
      fi
      ;;
    *)
      broken=$((broken + 1))
      status=BROKEN
      ;;
  esac
  printf '%-3s %-8s %-10s %-7s %s:%s %s: %s\n' "$id" "$status" "$test" "$class" "$file" "$line" "$op" \
    "$verdict"
  if [[ $record -eq 1 ]]; then
    awk -F'\t' -v OFS='\t' -v id="$id" -v result="$verdict" \
      '$1 == id { $11 = result } { print }' "$table" >"$table.tmp" && mv "$table.tmp" "$table"
  fi
done

# Summary
echo "${#ids[@]} mutants: $killed killed, $survived survived, $waived waived, $broken not built or line gone"
status=0
if [[ $survived -gt 0 ]]; then
  echo "FAIL mutants: $survived unwaived survivor(s)"
  status=1
fi
if [[ $broken -gt 0 ]]; then
  echo "FAIL mutants: $broken row(s) did not build or lost their line, and must leave the table"
  status=1
fi
if [[ $(awk -F'\t' '/^M[0-9]/ && $10 != "-"' "$table" | wc -l) -gt $max_waivers ]]; then
  echo "FAIL mutants: more than $max_waivers waivers in the table"
  status=1
fi
[[ $status -eq 0 ]] && echo "PASS mutants"
exit $status
