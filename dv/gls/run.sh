#!/usr/bin/env bash
# Gate-level check of one receiver
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
build=$(realpath -m "${MGO_GLS_BUILD:-$root/build/gls}")
seed=${MGO_GLS_SEED:-71}
jobs=${MGO_BUILD_JOBS:-2}
timeout_s=${MGO_GLS_TIMEOUT:-7200}
flow_dir=$build/flow
netlist=$(realpath -m "${MGO_GLS_NETLIST:-$flow_dir/results/ihp-sg13g2/mgo_rx_core/base/1_2_yosys.v}")
start=$(date +%s)

fail() {
  echo "FAIL gls: $*"
  exit 1
}

elapsed() {
  echo "$(( ($(date +%s) - start) / 60 )) min"
}

# Check the tools and the PDK
for tool in verilator iverilog vvp yosys python3; do
  command -v $tool >/dev/null || fail "$tool is not on PATH"
done
[[ -n ${PDK_ROOT:-} && -d $PDK_ROOT/ihp-sg13g2 ]] || fail "PDK_ROOT does not point at the IHP SG13G2 PDK"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
[[ -f $cells/sg13g2_stdcell.v && -f $cells/sg13g2_udp.v ]] || fail "no SG13G2 cell models in $cells"
mkdir -p "$build/rtl/run" "$build/netlist"

# Record receiver 0's ports in the top-level harness, unless a record is given
record=$(realpath -m "${MGO_GLS_RECORD:-$build/rtl/run/record.txt}")
if [[ -z ${MGO_GLS_RECORD:-} ]]; then
  echo "gls: building the top-level harness with the port recorder ($(elapsed))"
  (cd "$root" && verilator --cc --exe --build --assert --timing -j "$jobs" --x-assign unique --x-initial unique \
    --Mdir "$build/rtl/obj" -o sim -f dv/top/files.f -Idv/gls dv/gls/tb_gls_recorder.sv dv/gls/tb_gls_bind.sv \
    dv/top/main.cpp) >"$build/rtl/build.log" 2>&1 || fail "harness build failed, see $build/rtl/build.log"
  echo "gls: running gls_packet on the RTL, seed $seed ($(elapsed))"
  rm -f "$record"
  (cd "$build/rtl/run" && timeout "$timeout_s" ../obj/sim +verilator+rand+reset+2 +verilator+seed+20261220 \
    +test=gls_packet "+seed=$seed" "+gls_record=$record") >"$build/rtl/run/sim.log" 2>&1 || true
  grep -q '^PASS gls_packet' "$build/rtl/run/sim.log" || fail "the RTL run did not pass, see $build/rtl/run/sim.log"
fi
[[ -f $record ]] || fail "no record at $record"
echo "gls: $(grep -vc '^#' "$record") cycles recorded in $record"

# Synthesize with the layout flow unless a netlist is given
if [[ -z ${MGO_GLS_NETLIST:-} ]]; then
  [[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not point at the layout flow"
  echo "gls: synthesizing mgo_rx_core with the layout flow, NUM_CORES=$jobs ($(elapsed))"
  mkdir -p "$flow_dir"
  (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/dv/gls/config.mk" WORK_HOME="$flow_dir" \
    NUM_CORES="$jobs" synth) >"$build/flow.log" 2>&1 || fail "flow synthesis failed, see $build/flow.log"
fi
[[ -f $netlist ]] || fail "no netlist at $netlist"
echo "gls: netlist $netlist"

# Drop the ifnone paths, which Icarus cannot parse even when it ignores specify blocks
perl -0pe 's/ifnone\s*\([^;]*;//g' "$cells/sg13g2_stdcell.v" >"$build/netlist/sg13g2_stdcell.v"
if grep -q ifnone "$build/netlist/sg13g2_stdcell.v"; then fail "ifnone paths left in the cell models"; fi

# Start every flop, latch and SRAM bit at 0 instead of X in the diagnostic run, which tells a
# functional difference from an unknown value. It never passes the check. The flops and latches
# become behavioural in a copy of the cell models, because the state of a UDP cannot start at 0.
stdcell=$build/netlist/sg13g2_stdcell.v
sram=()
while read -r file; do sram+=("$root/$file"); done <"$root/dv/sram/sram.f"
plusargs=()
if [[ ${MGO_GLS_START:-x} == zero ]]; then
  echo "gls: diagnostic run, every flop, latch and SRAM bit starts at 0"
  stdcell=$build/netlist/sg13g2_stdcell_zero.v
  perl -pe 's/^(\s*)ihp_dff_r \(int_fwire_IQ, notifier, delayed_CLK, delayed_D, int_fwire_r, xcr_0\);/$1reg zero_q = 1\x27b0;\n$1always \@(posedge delayed_CLK or posedge int_fwire_r) zero_q <= int_fwire_r ? 1\x27b0 : delayed_D;\n$1assign int_fwire_IQ = zero_q;/; s/^(\s*)ihp_latch \(int_fwire_int_GATE, notifier, int_fwire_clk, delayed_GATE\);/$1reg zero_q = 1\x27b0;\n$1always \@* if (int_fwire_clk) zero_q = delayed_GATE;\n$1assign int_fwire_int_GATE = zero_q;/' \
    "$build/netlist/sg13g2_stdcell.v" >"$stdcell"
  for cell in $(grep -o -E 'sg13g2_(s?df|dl[hl]|lgcp)[a-z0-9_]*' "$netlist" | sort -u); do
    sed -n "/^module $cell /,/^endmodule/p" "$stdcell" | grep -q zero_q ||
      fail "the diagnostic run has no cell model starting at 0 for $cell"
  done
  sed -e "s/filler = 'x;/filler = '0;/" -e "s/^  logic \[Width-1:0\] dout;/  logic [Width-1:0] dout = '0;/" \
    "$root/dv/sram/tb_sram_macro.sv" >"$build/netlist/tb_sram_macro.sv"
  [[ $(diff "$root/dv/sram/tb_sram_macro.sv" "$build/netlist/tb_sram_macro.sv" | grep -c '^>') -eq 2 ]] ||
    fail "the SRAM model copy for the diagnostic run does not differ in exactly two lines"
  sram=("$build/netlist/tb_sram_macro.sv" "${sram[@]/*tb_sram_macro.sv/}")
  plusargs=(+zero_start)
fi

# Compile the netlist with the cell and SRAM models
python3 "$root/dv/gls/flops.py" "$netlist" --out "$build/netlist/tb_gls_flops.svh"
echo "gls: compiling the netlist with Icarus ($(elapsed))"
iverilog -g2012 -gno-specify -I "$root/dv/gls" -I "$build/netlist" -s tb_gls -o "$build/netlist/tb_gls.vvp" \
  "$netlist" "$stdcell" "$cells/sg13g2_udp.v" ${sram[@]} "$root/dv/gls/tb_gls.sv" \
  >"$build/netlist/compile.log" 2>&1 || fail "Icarus compile failed, see $build/netlist/compile.log"

# Play the stimulus into the netlist
echo "gls: playing the stimulus into the netlist ($(elapsed))"
response=$build/netlist/response.txt
rm -f "$response"
set +e
(cd "$build/netlist" && timeout "$timeout_s" vvp -n tb_gls.vvp "+stimulus=$record" "+response=$response" \
  "${plusargs[@]}") 2>&1 |
  tee "$build/netlist/sim.log" | grep --line-buffered -v -E '^(ERROR|WARNING|       Time)'
rc=${PIPESTATUS[0]}
set -e
[[ $rc -ne 124 ]] || fail "netlist run timed out after $timeout_s s"
[[ $rc -eq 0 ]] || fail "netlist run exit code $rc"

# Count the access rule violations that the SRAM models report from the release of reset on.
# The record starts with a clock edge before reset, when the enables are rightly unknown.
released=$(sed -n 's/.*reset released at cycle \([0-9]*\).*/\1/p' "$build/netlist/sim.log")
[[ -n $released ]] || fail "the netlist run reports no release of reset"
errors=$(awk -v from=$((released * 10000)) '/^(ERROR|WARNING)/ { pending = 1; next }
  pending && /Time:/ { if ($2 + 0 >= from) count++; pending = 0 } END { print count + 0 }' "$build/netlist/sim.log")
if [[ $errors -ne 0 ]]; then
  echo "gls: $errors errors and warnings from the SRAM models after reset, see $build/netlist/sim.log"
fi

# Compare the netlist's outputs with the RTL's, then judge the whole run
set +e
python3 "$root/dv/gls/compare.py" "$record" "$response" | tee "$build/compare.log"
set -e
echo "gls: done in $(elapsed)"
if [[ ${MGO_GLS_START:-x} == zero ]]; then
  fail "diagnostic run with every flop and SRAM bit starting at 0, which is not the gate-level check"
fi
grep -q '^PASS gls: netlist played' "$build/netlist/sim.log" || fail "the netlist run failed its own checks"
[[ $errors -eq 0 ]] || fail "the SRAM models reported $errors access rule violations"
grep -q '^PASS' "$build/compare.log" || fail "the netlist's outputs differ from the RTL's"
echo "PASS gls"
