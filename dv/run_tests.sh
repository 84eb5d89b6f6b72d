#!/usr/bin/env bash
# Unit and top-level test runner
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build_root=$(realpath -m "${MGO_TEST_BUILD:-$root/build/test}")
seed=${MGO_TEST_SEED:-20261220}
timeout_s=${MGO_TEST_TIMEOUT:-600}
cpus=$(nproc)
run_jobs=${MGO_TEST_JOBS:-$cpus}
build_jobs=${MGO_BUILD_JOBS:-$(((cpus + 1) / 2))}
known_fail=${MGO_KNOWN_FAIL:-$root/dv/known_fail.txt}
read -ra extra_args <<<"${MGO_VERILATOR_ARGS:-}"
export MGO_REPO_ROOT=$root

# Find the directory of a named test
test_dir() {
  if [[ -f $root/dv/unit/$1/files.f ]]; then
    echo "$root/dv/unit/$1"
  elif [[ -f $root/dv/$1/files.f ]]; then
    echo "$root/dv/$1"
  else
    return 1
  fi
}

# Build one test with Verilator
build_one() {
  local name=$1 dir out
  dir=$(test_dir "$name")
  out=$build_root/$name
  rm -rf "$out/obj"
  mkdir -p "$out"
  local args=(--assert --timing -j 2 --x-assign unique --x-initial unique
    --Mdir "$out/obj" -o sim -f "$dir/files.f" ${extra_args[@]+"${extra_args[@]}"})
  if [[ -f $dir/main.cpp ]]; then
    args=(--cc --exe --build "${args[@]}" "$dir/main.cpp")
  else
    args=(--binary "${args[@]}")
  fi
  if (cd "$root" && verilator "${args[@]}") >"$out/build.log" 2>&1; then
    echo "built $name"
  else
    echo "build of $name failed, see $out/build.log"
  fi
}

# Run one simulation and record PASS or FAIL with a reason
run_one() {
  local name=$1 run=$2
  shift 2
  local dir out result rc last
  dir=$(test_dir "$name")
  out=$build_root/$name/$run
  result=$build_root/$name/$run.result
  rm -rf "$out"
  mkdir -p "$out"
  if [[ ! -x $build_root/$name/obj/sim ]]; then
    echo "FAIL build failed" >"$result"
    return 0
  fi
  set +e
  (cd "$out" && timeout "$timeout_s" "$build_root/$name/obj/sim" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "$@") >"$out/sim.log" 2>&1
  rc=$?
  set -e
  last=$(grep -E '^(PASS|FAIL)' "$out/sim.log" | tail -n 1 || true)
  if [[ $rc -eq 124 ]]; then
    echo "FAIL wall-clock timeout after ${timeout_s} s" >"$result"
  elif [[ $rc -ne 0 ]]; then
    echo "FAIL exit code $rc${last:+ ($last)}" >"$result"
  elif [[ $last != PASS* ]]; then
    echo "FAIL no PASS line${last:+ ($last)}" >"$result"
  elif [[ -f $dir/check.py ]]; then
    set +e
    timeout "$timeout_s" python3 "$dir/check.py" "$out" >"$out/check.log" 2>&1
    rc=$?
    set -e
    last=$(grep -E '^(PASS|FAIL)' "$out/check.log" | tail -n 1 || true)
    if [[ $rc -ne 0 || $last != PASS* ]]; then
      echo "FAIL check.py exit code $rc${last:+ ($last)}" >"$result"
    else
      echo "PASS" >"$result"
    fi
  else
    echo "PASS" >"$result"
  fi
}

case ${1:-} in
  --build)
    build_one "$2"
    exit 0
    ;;
  --run)
    shift
    run_one "$@"
    exit 0
    ;;
esac

# Select tests
names=()
if [[ $# -gt 0 ]]; then
  for name in "$@"; do
    if ! test_dir "$name" >/dev/null; then
      echo "no test named $name (no dv/unit/$name/files.f or dv/$name/files.f)"
      echo "0 passed, 1 failed"
      exit 1
    fi
    names+=("$name")
  done
else
  for dir in "$root"/dv/unit/*/ "$root"/dv/top/ "$root"/dv/top_macros/; do
    [[ -f $dir/files.f ]] && names+=("$(basename "$dir")")
  done
fi
if [[ ${#names[@]} -eq 0 ]]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

# List runs as "<test> <run> <plusargs...>"
mkdir -p "$build_root"
run_list=$build_root/runs.list
: >"$run_list"
for name in "${names[@]}"; do
  runs=$(test_dir "$name")/runs.txt
  if [[ -f $runs ]]; then
    grep -vE '^[[:space:]]*(#|$)' "$runs" | sed "s/^/$name /" >>"$run_list"
  else
    echo "$name $name" >>"$run_list"
  fi
done

# Build, then run in parallel
echo "building ${#names[@]} test(s), $build_jobs at a time"
printf '%s\n' "${names[@]}" | xargs -P "$build_jobs" -I{} "$0" --build {}
echo "running $(wc -l <"$run_list") run(s), $run_jobs at a time, seed $seed"
xargs -P "$run_jobs" -L 1 "$0" --run <"$run_list"

# Report
passed=0
failed=0
xfail=0
while read -r name run _; do
  result=$(cat "$build_root/$name/$run.result" 2>/dev/null || echo "FAIL no result")
  reason=$(awk -v run="$run" '$1 == run { $1 = ""; print substr($0, 2); exit }' \
    "$known_fail" 2>/dev/null || true)
  if [[ -n $reason ]]; then
    if [[ $result == PASS ]]; then
      echo "XPASS $run (known failure: $reason)"
      passed=$((passed + 1))
    else
      echo "XFAIL $run: ${result#FAIL } (known failure: $reason)"
      xfail=$((xfail + 1))
    fi
  elif [[ $result == PASS ]]; then
    echo "PASS  $run"
    passed=$((passed + 1))
  else
    echo "FAIL  $run: ${result#FAIL }"
    failed=$((failed + 1))
  fi
done <"$run_list"
echo "$xfail xfail"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
