#!/usr/bin/env bash
# Mutant draw
#
# Usage: dv/mutants/draw.sh <seed> <control rows> <data rows> <unit>...
#        dv/mutants/draw.sh <seed> <unit or rtl/file.sv>:<control rows>:<data rows>...
# Appends the drawn rows to dv/mutants/table.tsv. The first form draws from the pooled lines of all
# units, the second draws its own quota from each unit or file. A seed is drawn once, and a row
# already in the table or in the same draw is never drawn again.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py
scratch=$root/build/mutants/draw

seed=$1
shift

# Files and unit test of each unit
declare -A unit_files=(
  [cfg]="mgo_cfg.sv mgo_cfg_tables.sv"
  [seq]="mgo_seq.sv"
  [ingress]="mgo_ingress.sv mgo_ingress_agc.sv"
  [detect]="mgo_detect.sv mgo_detect_coarse.sv mgo_detect_dc.sv mgo_detect_delay.sv mgo_detect_metric.sv"
  [derot]="mgo_derot.sv"
  [fft]="mgo_fft.sv mgo_fft_bfly.sv mgo_fft_bufmgr.sv mgo_fft_capture.sv mgo_fft_engine.sv
         mgo_fft_readout.sv mgo_fft_twiddle.sv"
  [egress]="mgo_egress.sv"
  [fifo]="mgo_fifo.sv mgo_sram_tp.sv"
  [sram]="mgo_sram_sp.sv"
  [clock_gate]="mgo_clock_gate.sv"
  [reset_sync]="mgo_reset_sync.sv"
  [finetime]="mgo_finetime.sv mgo_finetime_angle.sv mgo_finetime_cand.sv mgo_finetime_chain.sv
              mgo_finetime_edge.sv mgo_finetime_freq.sv mgo_finetime_queue.sv mgo_finetime_span.sv
              mgo_finetime_taprot.sv"
  [finetime_corr]="mgo_finetime_corr.sv mgo_finetime_array.sv mgo_finetime_code.sv"
  [pilot]="mgo_pilot.sv mgo_pilot_cordic.sv mgo_pilot_div.sv mgo_pilot_loop.sv mgo_pilot_pkg.sv"
  [eq]="mgo_eq.sv mgo_eq_cmul.sv mgo_eq_rotate.sv mgo_eq_scale.sv mgo_eq_stage.sv"
  [chanest]="mgo_chanest.sv mgo_chanest_recip.sv mgo_chanest_smooth.sv"
  [derot_cordic]="mgo_derot_cordic.sv"
)

# Unit test of a unit whose name is not that of its test
declare -A unit_test=(
  [derot_cordic]=derot
)

# Refuse a seed that has been drawn
if [[ -f $table ]] && grep -q "^# draw $seed " "$table"; then
  echo "seed $seed has been drawn already"
  exit 1
fi

# Draw from the committed RTL, because files being edited in the tree may not build
rm -rf "$scratch"
mkdir -p "$scratch/head"
commit=$(git -C "$root" rev-parse --short HEAD)
git -C "$root" archive HEAD rtl syn/formal dv/unit | tar -x -C "$scratch/head"
echo "drawing from commit $commit"

# Unit of an RTL file
file_unit() {
  local file=${1#rtl/} unit
  for unit in "${!unit_files[@]}"; do
    if [[ " $(echo ${unit_files[$unit]}) " == *" $file "* ]]; then
      echo "$unit"
      return 0
    fi
  done
  return 1
}

# List candidate lines per class of some units or files, as "<class> <unit> <file> <line>"
list_pool() {
  local name unit file
  for name in "$@"; do
    if [[ $name == rtl/* ]]; then
      unit=$(file_unit "$name") || { echo "no unit holds $name" >&2; exit 1; }
      files=${name#rtl/}
    else
      [[ -n ${unit_files[$name]:-} ]] || { echo "unknown unit $name" >&2; exit 1; }
      unit=$name
      files=${unit_files[$name]}
    fi
    for file in $files; do
      (cd "$scratch/head" && python3 "$mutate" candidates "rtl/$file") | while read -r class location; do
        echo "$class $unit ${location%%:*} ${location##*:}"
      done
    done
  done
}

# Check that a fault builds, on a scratch copy of rtl/
builds() {
  local test=$1 file=$2 line=$3 old=$4 new=$5
  rm -rf "$scratch/copy"
  mkdir -p "$scratch/copy/dv/unit" "$scratch/copy/syn"
  cp -r "$scratch/head/rtl" "$scratch/copy/"
  cp -r "$scratch/head/syn/formal" "$scratch/copy/syn/"
  cp -r "$scratch/head/dv/unit/$test" "$scratch/copy/dv/unit/"
  python3 "$mutate" patch "$scratch/copy/$file" "$line" "$old" "$new" >/dev/null
  (cd "$scratch/copy" && verilator --lint-only --timing --quiet -f "dv/unit/$test/files.f") \
    >"$scratch/lint.log" 2>&1
}

# Number rows on from the highest number ever drawn, counting rows that have left the table
next_id=1
if [[ -f $table ]]; then
  last_id=$(grep -o -E '\bM[0-9]+\b' "$table" | tr -d M | sort -n | tail -n 1 || true)
  next_id=$((10#${last_id:-0} + 1))
fi

# Draw lines per class from a pool in a fixed order, and pick each line's fault
rows=()
drawn=$scratch/drawn.txt
: >"$drawn"
draw_pool() {
  local pool=$1 source=$2 want_control=$3 want_data=$4 class want taken old ops op new test id
  echo "$(basename "$pool" .txt): $(grep -c '^control' "$pool" || true) control and" \
    "$(grep -c '^data' "$pool" || true) data lines"
  for class in control data; do
    case $class in
      control) want=$want_control ;;
      data) want=$want_data ;;
    esac
    taken=0
    while read -r _ unit file line; do
      [[ $taken -lt $want ]] || break
      old=$(sed -n "${line}p" "$scratch/head/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
      if grep -qxF "$file	$old" "$drawn" || { [[ -f $table ]] && awk -F'\t' -v f="$file" -v o="$old" \
        '$4 == f && $8 == o { found = 1 } END { exit !found }' "$table"; }; then
        continue
      fi
      ops=$(printf '%s\n' "$old" | python3 "$mutate" ops)
      for op in $(printf '%s\n' $ops | shuf --random-source=<(yes "$seed:$file:$line")); do
        new=$(printf '%s\n' "$old" | python3 "$mutate" apply "$op")
        test=${unit_test[$unit]:-$unit}
        if builds "$test" "$file" "$line" "$old" "$new" </dev/null; then
          id=$(printf 'M%02d' "$next_id")
          next_id=$((next_id + 1))
          echo "drew $id $class $file:$line $op"
          rows+=("$(printf '%s\t' "$id" "$unit" "$class" "$file" "$line" "$op" "$test" "$old" "$new" -)not run")
          printf '%s\t%s\n' "$file" "$old" >>"$drawn"
          taken=$((taken + 1))
          break
        fi
        echo "skipped $file:$line $op: does not build"
      done
    done < <(grep "^$class " "$pool" | shuf --random-source=<(yes "$source"))
    if [[ $taken -lt $want ]]; then
      echo "only $taken $class lines drawn of $want from $(basename "$pool" .txt)"
      exit 1
    fi
  done
}

if [[ $1 =~ ^[0-9]+$ ]]; then
  # One pool for all units, with the seed alone as random source
  want_control=$1
  want_data=$2
  shift 2
  list_pool "$@" >"$scratch/pool.txt"
  draw_pool "$scratch/pool.txt" "$seed" "$want_control" "$want_data"
  summary="$want_control control and $want_data data lines from: $*"
else
  # One pool and quota per unit or file, each with its own random source
  summary="control and data lines per unit or file:"
  for spec in "$@"; do
    IFS=: read -r name want_control want_data <<<"$spec"
    pool=$scratch/$(echo "$name" | tr '/' '_').txt
    list_pool "$name" >"$pool"
    draw_pool "$pool" "$seed:$name" "$want_control" "$want_data"
    summary+=" $name $want_control+$want_data,"
  done
  summary=${summary%,}
fi

# Start a new table with its column names
if [[ ! -f $table ]]; then
  cat >"$table" <<'EOF'
# Mutant table
# Every row is a deliberate test bug. dv/mutants/run.sh applies it to a copy of rtl/ and runs the
# named unit test on that copy. No switch in the design selects a mutant.
# A row is matched by its old text, with the line number as a hint. A row leaves the table only if
# it does not build or its line is gone, and later draws only add rows.
# id unit class file line operator test old new waiver result
EOF
fi

# Append the rows under a draw line
{
  echo "# draw $seed at $commit, $summary"
  printf '%s\n' "${rows[@]}"
} >>"$table"
echo "appended ${#rows[@]} rows to dv/mutants/table.tsv"
