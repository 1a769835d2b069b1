#!/usr/bin/env bash
# Netlist simulation of the synthesized default build in Icarus: netlist.sh <build folder> [netlist]
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=${1:-build/netlist}
[[ $out = /* ]] || out="$root/$out"
netlist=${2:-${CLL_NETLIST:-}}
messages=${NETLIST_MESSAGES:-12}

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
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[[ -f $cells/empty.v ]] || fail "no ASAP7 cell models under $cells"
for tool in iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
mkdir -p "$out"

# Two netlist instances facing each other, or with NETLIST_PAIR=0 one
# instance with its lanes looped back, which needs about half the memory
NETLIST_PAIR=${NETLIST_PAIR:-1}
defines=(CLL_PAIR)
[[ $NETLIST_PAIR == 0 ]] && defines=()
# NETLIST_PROBE=1 also writes the unit ports of side 0 in every cycle
[[ ${NETLIST_PROBE:-0} == 1 ]] && defines+=(CLL_PROBE)
log=$out/netlist.log
rm -f "$out"/probe_*.txt
echo "netlist: $netlist"
[[ " ${defines[*]} " == *" CLL_PAIR "* ]] && echo "netlist: two instances" || echo "netlist: one instance looped back"
# Icarus needs about 7.4 GB to compile one instance and 13.5 GB for two, so
# stop here rather than have the compiler killed on a loaded machine
need_kb=$((NETLIST_PAIR == 0 ? 8 : 14))
need_kb=$((need_kb * 1024 * 1024))
avail_kb=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo 2> /dev/null)
if [[ -n $avail_kb ]] && ((avail_kb < need_kb)); then
  fail "the compile needs about $((need_kb / 1048576)) GB and $((avail_kb / 1048576)) GB is available"
fi

status=0
/usr/bin/time -f "netlist: compiled in %e s, %M KB peak" \
  iverilog -g2012 "${defines[@]/#/-D}" -o "$out/netlist.vvp" -s cll_link_netlist_tb "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" syn/models/fake*.sv dv/netlist/cll_link_netlist_tb.sv > "$log" 2>&1 ||
  status=$?
killed() { ((status == 137)) || grep -q 'terminated by signal 9' "$log"; }
((status != 0)) && killed && fail "the compiler was killed, most likely out of memory (see $log)"
((status == 0)) || fail "the netlist did not compile (see $log)"
/usr/bin/time -f "netlist: simulated in %e s, %M KB peak" \
  vvp -n "$out/netlist.vvp" +messages="$messages" +probe="$out/probe_netlist.txt" >> "$log" 2>&1 || status=$?
((status != 0)) && killed && fail "the simulator was killed, most likely out of memory (see $log)"

# The same testbench on the RTL in Verilator, for the first unit port that differs
if [[ ${NETLIST_PROBE:-0} == 1 ]]; then
  verilator --binary --timing -j "${VERILATOR_JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
    "${defines[@]/#/+define+}" -Irtl rtl/lint.vlt rtl/cll_pkg.sv rtl/cll_gf_pkg.sv -y rtl rtl/cll_link.sv \
    dv/netlist/cll_link_netlist_tb.sv --top-module cll_link_netlist_tb --Mdir "$out/rtl" -o tb_rtl \
    > "$out/rtl.log" 2>&1 &&
    "$out/rtl/tb_rtl" +messages="$messages" +probe="$out/probe_rtl.txt" >> "$out/rtl.log" 2>&1 ||
    echo "probe: the RTL run failed (see $out/rtl.log)"
  if cmp -s "$out/probe_rtl.txt" "$out/probe_netlist.txt"; then
    echo "probe: unit ports of the netlist and the RTL equal in every cycle"
  else
    echo "probe: first differences, RTL (<) against netlist (>):"
    diff "$out/probe_rtl.txt" "$out/probe_netlist.txt" | head -8 | cut -c1-160
  fi
fi

# Both checks must report a pass; a missing line is a failure
grep -E '^netlist: (compiled|simulated)|^(reset_from_x|traffic|side|FAIL)' "$log"
passed=0
failed=0
for check in reset_from_x traffic; do
  if grep -q "^$check: pass" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "netlist: $check FAILED (see $log)"
  fi
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
