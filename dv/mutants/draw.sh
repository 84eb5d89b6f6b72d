#!/usr/bin/env bash
# Mutant draw
#
# Usage: dv/mutants/draw.sh <seed> <control rows> <data rows> <unit>...
# Appends the drawn rows to dv/mutants/table.tsv. A seed is drawn once, and a row already in the
# table is never drawn again.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/table.tsv
mutate=$root/dv/mutants/mutate.py
scratch=$root/build/mutants/draw

seed=$1
want_control=$2
want_data=$3
shift 3

# Files and unit test of each unit
declare -A unit_files=(
  [cfg]="mgo_cfg.sv mgo_cfg_tables.sv"
  [seq]="mgo_seq.sv"
  [ingress]="mgo_ingress.sv mgo_ingress_agc.sv"
  [detect]="mgo_detect.sv mgo_detect_coarse.sv mgo_detect_delay.sv mgo_detect_metric.sv"
  [derot]="mgo_derot.sv"
  [fft]="mgo_fft.sv mgo_fft_bfly.sv mgo_fft_bufmgr.sv mgo_fft_capture.sv mgo_fft_engine.sv
         mgo_fft_readout.sv mgo_fft_twiddle.sv"
  [egress]="mgo_egress.sv"
  [fifo]="mgo_fifo.sv"
  [sram]="mgo_sram_sp.sv"
  [clock_gate]="mgo_clock_gate.sv"
  [reset_sync]="mgo_reset_sync.sv"
  [finetime]="mgo_finetime.sv mgo_finetime_angle.sv mgo_finetime_edge.sv mgo_finetime_freq.sv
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
git -C "$root" archive HEAD rtl dv/unit | tar -x -C "$scratch/head"
echo "drawing from commit $commit"

# List candidate lines per class, as "<class> <unit> <file> <line>"
pool=$scratch/pool.txt
for unit in "$@"; do
  [[ -n ${unit_files[$unit]:-} ]] || { echo "unknown unit $unit"; exit 1; }
  for file in ${unit_files[$unit]}; do
    (cd "$scratch/head" && python3 "$mutate" candidates "rtl/$file") | while read -r class location; do
      echo "$class $unit ${location%%:*} ${location##*:}"
    done
  done
done >"$pool"
echo "candidate lines: $(grep -c '^control' "$pool" || true) control, $(grep -c '^data' "$pool" || true) data"

# Check that a fault builds, on a scratch copy of rtl/
builds() {
  local test=$1 file=$2 line=$3 old=$4 new=$5
  rm -rf "$scratch/copy"
  mkdir -p "$scratch/copy/dv/unit"
  cp -r "$scratch/head/rtl" "$scratch/copy/"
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

# Draw lines per class in a fixed order, and pick each line's fault
rows=()
for class in control data; do
  case $class in
    control) want=$want_control ;;
    data) want=$want_data ;;
  esac
  taken=0
  while read -r _ unit file line; do
    [[ $taken -lt $want ]] || break
    old=$(sed -n "${line}p" "$scratch/head/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    if [[ -f $table ]] && awk -F'\t' -v f="$file" -v o="$old" \
      '$4 == f && $8 == o { found = 1 } END { exit !found }' "$table"; then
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
        taken=$((taken + 1))
        break
      fi
      echo "skipped $file:$line $op: does not build"
    done
  done < <(grep "^$class " "$pool" | shuf --random-source=<(yes "$seed"))
  if [[ $taken -lt $want ]]; then
    echo "only $taken $class lines drawn of $want"
    exit 1
  fi
done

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
  echo "# draw $seed at $commit, $want_control control and $want_data data lines from: $*"
  printf '%s\n' "${rows[@]}"
} >>"$table"
echo "appended ${#rows[@]} rows to dv/mutants/table.tsv"
