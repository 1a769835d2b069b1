#!/usr/bin/env bash
# Netlist simulation of the synthesized default build: netlist.sh <build folder> [netlist]
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=${1:-build/netlist}
[[ $out = /* ]] || out="$root/$out"
netlist=${2:-${CLL_NETLIST:-}}
test_name=${NETLIST_TEST:-clean_x4}
jobs=${VERILATOR_JOBS:-2}

fail() {
  echo "netlist: FAILED: $*"
  echo "0 passed, 1 failed"
  exit 1
}

# The netlist of make synth unless one is given
if [[ -z $netlist ]]; then
  base=build/synth/cll_link/results/asap7/cll_link/base
  netlist=$base/1_synth.v
  [[ -f $netlist ]] || netlist=$base/1_2_yosys.v
fi
[[ -f $netlist ]] || fail "no netlist at $netlist (run make synth first)"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[[ -f $cells/dff.v && -f $cells/empty.v ]] || fail "no ASAP7 cell models under $cells"
for tool in iverilog vvp verilator; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
mkdir -p "$out"
rams=(syn/models/fake*.sv)
passed=0
failed=0

# Reset from an unknown state in Icarus, with the PDK's own cell models
log=$out/reset.log
if iverilog -g2012 -o "$out/reset.vvp" -s cll_link_reset_tb "$netlist" "$cells"/*RVT*.v \
  "$cells/empty.v" "${rams[@]}" dv/netlist/cll_link_reset_tb.sv > "$log" 2>&1 &&
  vvp -n "$out/reset.vvp" >> "$log" 2>&1 && grep -q '^1 passed, 0 failed' "$log"; then
  passed=$((passed + 1))
  echo "netlist reset_from_x: pass"
else
  failed=$((failed + 1))
  echo "netlist reset_from_x: FAIL, log $log"
  grep -E '^FAIL|error' "$log" | head -5 | sed 's/^/    /'
fi
grep -E '^(in reset|after reset|ID register)' "$log" | sed 's/^/    /'

# Both harness instances as netlists in Verilator. Verilator cannot read the
# PDK's UDP flop models, so the flow's dff.v and our own flop models stand in.
log=$out/harness.log
harness=$out/harness
mkdir -p "$harness"
/usr/bin/time -f "netlist: harness build %e s, %M KB peak" \
  verilator --cc --exe --build -j "$jobs" -O1 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --top-module cll_link \
  -CFLAGS "-O1 -std=c++17 -DTB_MAX_LANES=4 -DTB_NUM_VC=4 -I$root/dv/ref -I$root/sw" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$harness" -o tb_link \
  "$netlist" "$cells"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_*.v "$cells/dff.v" "$cells/empty.v" \
  syn/models/asap7_seq_cells.v "${rams[@]}" \
  dv/tb/*.cpp dv/ref/*.cpp > "$log" 2>&1
build_rc=$?
grep '^netlist: harness build' "$log"
if [[ $build_rc -ne 0 ]]; then
  failed=$((failed + 1))
  echo "netlist $test_name: FAIL, harness did not build, log $log"
  tail -5 "$log" | sed 's/^/    /'
elif (cd "$harness" && ./tb_link "$test_name" 1) >> "$log" 2>&1; then
  passed=$((passed + 1))
  echo "netlist $test_name: pass"
else
  failed=$((failed + 1))
  echo "netlist $test_name: FAIL, log $log"
fi
grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 | sed 's/^/    harness: /'

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
