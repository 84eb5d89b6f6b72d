#!/usr/bin/env bash
# Mutant runner
#
# Usage: dv/mutants/run.sh [--record] [id...]
# Applies each row of dv/mutants/table.tsv to its own copy of rtl/ and runs the row's unit test on
# the copy. A failing check or the testbench's cycle watchdog kills a mutant. A build error, a
# wall-clock time-out or a crash does not, and neither does a run listed in dv/known_fail.txt.
# --record writes the results into the table.
#
# A waiver of the form "proved by <command>: <reason>" names an equivalence proof, dv/mutants/equiv.sh
# (eqy) or dv/mutants/miter.sh (SymbiYosys), with the row's id among its arguments. Every such proof in
# the table is rerun on each call, alongside the tests, and a row whose proof passes is counted as
# proved, not waived. A proof that fails or cannot run fails the call.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py
out=$(realpath -m "${MGO_MUTANT_BUILD:-$root/build/mutants}")
jobs=${MGO_MUTANT_JOBS:-$(nproc)}
timeout_s=${MGO_MUTANT_TIMEOUT:-300}
run_times=$root/dv/run_times.txt
known_fail=$root/dv/known_fail.txt
max_waivers=2

# Share the object cache of the tests, so that a copy recompiles only the files its fault changes
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Run one row on its own copy
run_row() {
  local id=$1 unit class file line op test old new waiver result copy log first run runs
  IFS=$'\t' read -r id unit class file line op test old new waiver result \
    < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  copy=$out/$id/repo
  rm -rf "${out:?}/$id"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -c . | tar -C "$copy" -x

  # Apply the fault by its old text, the line number being a hint
  if ! python3 "$mutate" patch "$copy/$file" "$line" "$old" "$new" >"$out/$id/patch.log" 2>&1; then
    head -n 1 "$out/$id/patch.log" >"$out/$id/verdict"
    return 0
  fi
  if ! diff -q "$root/$file" "$copy/$file" >/dev/null; then
    diff "$root/$file" "$copy/$file" >"$out/$id/patch.diff" || true
  fi

  MGO_TEST_BUILD=$out/$id/build MGO_TEST_TIMEOUT=$timeout_s \
    "$copy/dv/run_tests.sh" "$test" >"$out/$id/test.log" 2>&1 || true

  # Classify the outcome from the runs' own logs
  if [[ ! -x $out/$id/build/$test/obj/sim ]]; then
    echo "no build" >"$out/$id/verdict"
    return 0
  fi

  # Leave out the runs listed as known failures, which fail without the fault as well
  runs=()
  for result in "$out/$id/build/$test"/*.result; do
    [[ -f $result ]] || continue
    run=$(basename "$result" .result)
    if ! awk -v run="$run" '$1 == run { found = 1 } END { exit !found }' "$known_fail" 2>/dev/null; then
      runs+=("$out/$id/build/$test/$run")
    fi
  done
  if [[ ${#runs[@]} -eq 0 ]]; then
    echo "no run" >"$out/$id/verdict"
    return 0
  fi
  first=$(for run in "${runs[@]}"; do cat "$run/sim.log" "$run/check.log" 2>/dev/null; done |
    grep -m1 -E '^FAIL|%Error: .*Assertion failed|%Error: .*mgo_\w+_chk' || true)
  if [[ -n $first ]]; then
    echo "killed ${first:0:120}" >"$out/$id/verdict"
  elif grep -qs 'wall-clock timeout' "${runs[@]/%/.result}"; then
    echo "survived, wall-clock time-out" >"$out/$id/verdict"
  elif grep -qsv '^PASS' "${runs[@]/%/.result}"; then
    echo "survived, $(grep -hv '^PASS' "${runs[@]/%/.result}" | head -n 1)" >"$out/$id/verdict"
  else
    echo "survived" >"$out/$id/verdict"
  fi
}

# Print the proof command of a row's waiver, or nothing if the waiver names none
proof_command() {
  awk -F'\t' -v id="$1" '$1 == id && $10 ~ /^proved by / {
    command = substr($10, 11)
    sub(/: .*/, "", command)
    print command
  }' "$table"
}

# Rerun the proof that a row's waiver names
prove_row() {
  local id=$1 command words word script has_id=0
  mkdir -p "$out/proof"
  command=$(proof_command "$id")
  read -r -a words <<<"$command"
  script=${words[0]:-}
  if [[ $script != dv/mutants/equiv.sh && $script != dv/mutants/miter.sh ]]; then
    echo "failed, no equivalence script in its waiver" >"$out/proof/$id.verdict"
    return 0
  fi
  for word in "${words[@]:1}"; do
    if [[ $word == "$id" ]]; then
      has_id=1
    elif [[ $word =~ ^M[0-9]+$ ]]; then
      has_id=0
      break
    fi
  done
  if [[ $has_id -eq 0 ]]; then
    echo "failed, the proof is not the row's own" >"$out/proof/$id.verdict"
    return 0
  fi
  if (cd "$root" && MGO_MUTANT_BUILD=$out "${words[@]}") >"$out/proof/$id.log" 2>&1; then
    echo "proved by $(grep -m1 '^PASS' "$out/proof/$id.log" | sed -E 's/^PASS [a-z]+: M[0-9]+ proved equivalent,? *//')" \
      >"$out/proof/$id.verdict"
  else
    echo "failed, $(grep -m1 '^FAIL' "$out/proof/$id.log" | cut -d: -f2- | sed 's/^ *//')" >"$out/proof/$id.verdict"
  fi
}

# Rerun one proof and print its verdict and wall time
if [[ ${1:-} == --proof ]]; then
  start=$SECONDS
  prove_row "$2"
  seconds=$((SECONDS - start))
  echo "$2 proof $(cut -c 1-80 "$out/proof/$2.verdict") in $seconds s"
  exit 0
fi

# Run one row and print its verdict and wall time as it finishes
if [[ ${1:-} == --row ]]; then
  start=$SECONDS
  run_row "$2"
  seconds=$((SECONDS - start))
  echo "$seconds" >"$out/$2/time"
  echo "$2 $(cat "$out/$2/verdict" | cut -c 1-60) in $seconds s"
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

# Order the rows by the build and run time of their test, the longest first
mkdir -p "$out"
ordered=$(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" '$1 == id { print id, $7 }' "$table"
done | awk -v times="$run_times" '
  BEGIN {
    while ((getline line < times) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/) continue
      split(line, field, " ")
      seconds[field[1]] += field[3]
    }
  }
  { printf "%d %d %s\n", $2 in seconds ? seconds[$2] : 1e9, NR, $1 }' | sort -k1,1nr -k2,2n | cut -d' ' -f3)

# Each row copies the repository and runs its test in the shared pool of jobs, and the proofs that
# the table's waivers name run in the same pool, first because eqy takes about a minute
mapfile -t proved_ids < <(awk -F'\t' '/^M[0-9]/ && $10 ~ /^proved by / { print $1 }' "$table")
schedule=$out/schedule.mk
{
  echo ".PHONY: all"
  for id in "${proved_ids[@]}"; do
    echo "all: proof/$id"
    echo ".PHONY: proof/$id"
    echo "proof/$id:"
    printf '\t+@%q --proof %q\n' "$root/dv/mutants/run.sh" "$id"
  done
  for id in $ordered; do
    echo "all: row/$id"
    echo ".PHONY: row/$id"
    echo "row/$id:"
    printf '\t+@%q --row %q\n' "$root/dv/mutants/run.sh" "$id"
  done
} >"$schedule"
for id in "${ids[@]}"; do
  rm -f "$out/$id/verdict"
done
for id in "${proved_ids[@]}"; do
  rm -f "$out/proof/$id.verdict"
done
if [[ ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
  echo "running ${#ids[@]} mutant(s) in the jobs of the calling make, time-out ${timeout_s} s per run"
  make --no-print-directory -k -f "$schedule" all || true
else
  echo "running ${#ids[@]} mutant(s), $jobs jobs at a time, time-out ${timeout_s} s per run"
  make --no-print-directory -k -j "$jobs" -f "$schedule" all || true
fi

# Report one line per proof, then one per row
unproved=0
for id in "${proved_ids[@]}"; do
  proof=$(cat "$out/proof/$id.verdict" 2>/dev/null || echo "failed, no result")
  [[ $proof == proved* ]] || unproved=$((unproved + 1))
  printf '%-3s proof    %s\n' "$id" "$proof"
done
killed=0
survived=0
waived=0
proved=0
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
      if [[ $waiver == "proved by "* ]] && grep -qs '^proved' "$out/proof/$id.verdict"; then
        proved=$((proved + 1))
        status=proved
      elif [[ $waiver == "proved by "* ]]; then
        survived=$((survived + 1))
        status=SURVIVED
      elif [[ $waiver != - ]]; then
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
echo "${#ids[@]} mutants: $killed killed, $survived survived, $proved proved equivalent, $waived waived," \
  "$broken not built, line gone or hint off"
status=0
if [[ $unproved -gt 0 ]]; then
  echo "FAIL mutants: $unproved equivalence proof(s) failed or did not run"
  status=1
fi
if [[ $survived -gt 0 ]]; then
  echo "FAIL mutants: $survived unwaived survivor(s)"
  status=1
fi
if [[ $broken -gt 0 ]]; then
  echo "FAIL mutants: $broken row(s) did not build, lost their line or have a line hint that has drifted"
  status=1
fi
# Count every waiver of the table, except those whose proof passed in this call
waivers=0
while IFS= read -r id; do
  if [[ " ${proved_ids[*]} " != *" $id "* ]] || ! grep -qs '^proved' "$out/proof/$id.verdict"; then
    waivers=$((waivers + 1))
  fi
done < <(awk -F'\t' '/^M[0-9]/ && $10 != "-" { print $1 }' "$table")
echo "waivers in the table: $waivers, at most $max_waivers"
if [[ $waivers -gt $max_waivers ]]; then
  echo "FAIL mutants: more than $max_waivers waivers in the table"
  status=1
fi
[[ $status -eq 0 ]] && echo "PASS mutants"
exit $status
