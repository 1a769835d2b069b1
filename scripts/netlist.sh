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

# One instance with its lanes looped back, or with NETLIST_PAIR=1 two instances
defines=()
[[ ${NETLIST_PAIR:-0} == 1 ]] && defines=(-D CLL_PAIR)
log=$out/netlist.log
echo "netlist: $netlist"
/usr/bin/time -f "netlist: compiled in %e s, %M KB peak" \
  iverilog -g2012 "${defines[@]}" -o "$out/netlist.vvp" -s cll_link_netlist_tb "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" syn/models/fake*.sv dv/netlist/cll_link_netlist_tb.sv > "$log" 2>&1 ||
  fail "the netlist did not compile (see $log)"
/usr/bin/time -f "netlist: simulated in %e s, %M KB peak" \
  vvp -n "$out/netlist.vvp" +messages="$messages" >> "$log" 2>&1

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
