#!/usr/bin/env bash
# Egress proof fault check
#
# Usage: syn/formal/faults.sh
# Applies each deliberate test bug below to its own copy of rtl/ and syn/formal/, and runs the
# prove_state and bmc tasks of mgo_egress.sby on the copy. A fault is caught when both tasks end
# with a failed assertion. A pass, an error or a time-out of either task fails the check.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=$(realpath -m "${MGO_FORMAL_FAULT_BUILD:-$root/build/formal/faults}")
mutate=$root/dv/mutants/mutate.py
timeout_s=${FORMAL_TIMEOUT:-1800}

# Deliberate test bugs: name, file, line hint, old text, new text
faults=(
  "head_hold_off|rtl/mgo_egress.sv|121|assign head_other_pkt = fifo_pop_valid && record_pending && fifo_tone.pkt != send_pkt;|assign head_other_pkt = 1'b0;"
  "tone_count_frozen|rtl/mgo_egress.sv|199|slot_tones_q[slot]   <= slot_tones_q[slot] + ToneCountWidth'(1);|slot_tones_q[slot]   <= slot_tones_q[slot];"
  "fifo_reads_write_entry|rtl/mgo_fifo.sv|68|assign ram_b_addr  = head_write ? wr_ptr_q : rd_ptr_next;|assign ram_b_addr  = wr_ptr_q;"
)

missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name file line old new <<<"$fault"
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/syn"
  cp -r "$root/rtl" "$copy/"
  cp -r "$root/syn/formal" "$copy/syn/"

  # Apply the fault by its old text
  if ! python3 "$mutate" patch "$copy/$file" "$line" "$old" "$new" >"$copy/patch.log" 2>&1; then
    echo "FAIL formal fault $name: line gone from $file"
    missed=1
    continue
  fi

  # Run both tasks and expect a failed assertion from each
  for task in prove_state bmc; do
    echo "formal fault $name: running $task"
    (cd "$copy/syn/formal" && TMPDIR=/tmp timeout "$timeout_s" sby -f -d "$copy/$task" mgo_egress.sby \
      "$task" >"$copy/$task.log" 2>&1) || true
    assertion=$(grep -m1 -oE 'Assert failed in [^:]+: \S+' "$copy/$task.log" | sed -e 's/.*: //' || true)
    if grep -qE 'DONE \((FAIL|UNKNOWN), rc=(2|4)\)' "$copy/$task.log" && [[ -n $assertion ]]; then
      step=$(grep -oE 'Checking assertions in step [0-9]+' "$copy/$task.log" | tail -n 1 | grep -oE '[0-9]+$' || true)
      if [[ $task == bmc ]]; then
        echo "caught formal fault $name by $task: $assertion fails in step $step"
      else
        echo "caught formal fault $name by $task: $assertion fails the induction step"
      fi
    else
      echo "FAIL formal fault $name: $task did not end with a failed assertion, see $copy/$task.log"
      missed=1
    fi
  done
done

if [[ $missed -ne 0 ]]; then
  echo "FAIL formal faults"
  exit 1
fi
echo "PASS formal faults: ${#faults[@]} faults caught"
