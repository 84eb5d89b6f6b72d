#!/usr/bin/env bash
# Unit and top-level test runner
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build_root=$(realpath -m "${MGO_TEST_BUILD:-$root/build/test}")
seed=${MGO_TEST_SEED:-20261220}
timeout_s=${MGO_TEST_TIMEOUT:-600}
cpus=$(nproc)
run_jobs=${MGO_TEST_JOBS:-$cpus}
build_jobs=${MGO_BUILD_JOBS:-$cpus}
known_fail=${MGO_KNOWN_FAIL:-$root/dv/known_fail.txt}
run_times=${MGO_RUN_TIMES:-$root/dv/run_times.txt}
read -ra extra_args <<<"${MGO_VERILATOR_ARGS:-}"
export MGO_REPO_ROOT=$root

# Cache object files across builds and repository copies
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
fi

# Run make in the jobserver of a calling make, or in its own with the given number of jobs
sub_make() {
  local jobs=$1
  shift
  if [[ ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
    make --no-print-directory "$@"
  else
    make --no-print-directory -j "$jobs" "$@"
  fi
}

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
  local name=$1 dir out start=$SECONDS
  dir=$(test_dir "$name")
  out=$build_root/$name
  rm -rf "$out/obj"
  mkdir -p "$out"
  local args=(--cc --exe --assert --timing --verilate-jobs 2 --output-groups 0 --x-assign unique
    --x-initial unique --Mdir "$out/obj" -o sim -f "$dir/files.f" ${extra_args[@]+"${extra_args[@]}"})
  local make_vars=()
  if [[ -f $dir/main.cpp ]]; then
    args+=("$dir/main.cpp")

    # Optimize the C++ harness for speed, because its reference model takes most of a run
    make_vars=(OPT_FAST=-O2)
  else
    args+=(--main)
  fi

  # Verilate, then compile each C++ file as its own job
  if (cd "$root" && verilator "${args[@]}" &&
    sub_make "$build_jobs" -C "$out/obj" -f "$(model_makefile "$out/obj")" ${make_vars[@]+"${make_vars[@]}"}) \
    >"$out/build.log" 2>&1; then
    echo "built $name in $((SECONDS - start)) s"
  else
    echo "build of $name failed after $((SECONDS - start)) s, see $out/build.log"
  fi
  echo "$((SECONDS - start))" >"$out/build.time"
}

# Name the makefile that Verilator wrote for the model
model_makefile() {
  local makefile
  for makefile in "$1"/V*.mk; do
    if [[ $makefile != *_classes.mk ]]; then
      basename "$makefile"
      return 0
    fi
  done
  return 1
}

# Run one simulation and record PASS or FAIL with a reason
run_sim() {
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

# Run one simulation and print its result and wall time as it finishes
run_one() {
  local start=$SECONDS seconds
  run_sim "$@"
  seconds=$((SECONDS - start))
  echo "$seconds" >"$build_root/$1/$2.time"
  echo "$(head -c 4 "$build_root/$1/$2.result") $1 $2 in $seconds s"
}

# Write the wall times of the last builds and runs in the build folder as the committed list
record_times() {
  local name run
  if [[ ! -f $build_root/runs.list ]]; then
    echo "no runs listed in $build_root, run make test first"
    exit 1
  fi
  {
    echo "# Wall time in seconds of each build (-) and run of make test, longest first."
    echo "# Written by dv/run_tests.sh --record-times (make run-times) from the last make test."
    while read -r name run _; do
      echo "$name -"
      echo "$name $run"
    done <"$build_root/runs.list" | awk '!seen[$0]++' | while read -r name run; do
      if [[ $run == - && -f $build_root/$name/build.time ]]; then
        echo "$name - $(cat "$build_root/$name/build.time")"
      elif [[ -f $build_root/$name/$run.time ]]; then
        echo "$name $run $(cat "$build_root/$name/$run.time")"
      fi
    done | sort -k3,3nr -k1,2
  } >"$run_times.tmp"
  mv "$run_times.tmp" "$run_times"
  echo "wrote $(grep -vc '^#' "$run_times") times to $run_times"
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
  --record-times)
    record_times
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

# Order the runs by the time of their build and run, the longest first and unknown runs before all
ordered=$build_root/runs.ordered
awk -v times="$run_times" '
  BEGIN {
    while ((getline line < times) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/) continue
      split(line, field, " ")
      seconds[field[1] " " field[2]] = field[3]
    }
  }
  {
    key = $1 " " $2
    build = ($1 " -") in seconds ? seconds[$1 " -"] : 0
    weight = key in seconds ? build + seconds[key] : 1e9
    printf "%d %d %s\n", weight, NR, $0
  }' "$run_list" | sort -k1,1nr -k2,2n | cut -d' ' -f3- >"$ordered"

# Each run waits for its own build only, and every job shares one pool
schedule=$build_root/schedule.mk
quote() {
  local word quoted=()
  for word in "$@"; do
    word=$(printf '%q' "$word")
    quoted+=("${word//\$/\$\$}")
  done
  echo "${quoted[*]}"
}
{
  echo ".PHONY: all"
  while read -r name run _; do
    echo "all: run/$name/$run"
  done <"$ordered"
  for name in "${names[@]}"; do
    echo ".PHONY: build/$name"
    echo "build/$name:"
    printf '\t+@%s\n' "$(quote "$root/dv/run_tests.sh" --build "$name")"
  done
  while read -r name run args; do
    read -ra plusargs <<<"$args"
    echo ".PHONY: run/$name/$run"
    echo "run/$name/$run: build/$name"
    printf '\t@%s\n' "$(quote "$root/dv/run_tests.sh" --run "$name" "$run" ${plusargs[@]+"${plusargs[@]}"})"
  done <"$ordered"
} >"$schedule"

# Build and run, dropping the results of earlier runs first
while read -r name run _; do
  rm -f "$build_root/$name/$run.result" "$build_root/$name/$run.time"
done <"$run_list"
if [[ ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
  echo "building ${#names[@]} test(s) and running $(wc -l <"$run_list") run(s) in the jobs of the calling make, seed $seed"
else
  echo "building ${#names[@]} test(s) and running $(wc -l <"$run_list") run(s), $run_jobs jobs at a time, seed $seed"
fi
sub_make "$run_jobs" -k -f "$schedule" all || true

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
