#!/bin/sh
# Build and run one Verilator run of the formal properties: run.sh UNIT [plusargs]
set -e
cd "$(dirname "$0")/../.."
unit=$1
shift
rtl=${RTL_DIR:-rtl}
props=$unit
params=
out=${BUILD_DIR:-build/formal/sva}/$unit
mkdir -p "$out"

case $unit in
  async_fifo)
    defines="+define+FLUSHES +define+MIDRUN_RESETS"
    files="$rtl/cll_sync.sv $rtl/cll_rst_sync.sv $rtl/cll_async_fifo.sv"
    ;;
  credit_mgr)
    defines="+define+CLL_NUM_VC=2"
    files="$rtl/cll_credit_mgr.sv"
    ;;
  credit_mgr_512)
    props=credit_mgr
    defines="+define+CLL_NUM_VC=2"
    params="-GRX_VC_SLOTS=512"
    files="$rtl/cll_credit_mgr.sv"
    ;;
  rx_reorder)
    defines="+define+CLL_MAX_LANES=8"
    files="$rtl/cll_ram_1r1w.sv $rtl/cll_rx_reorder_first.sv $rtl/cll_rx_reorder_copy.sv $rtl/cll_rx_reorder_nak.sv $rtl/cll_rx_reorder.sv formal/rx_reorder/cll_rx_reorder_nak_agree.sv"
    ;;
  tx_seq)
    defines="+define+CLL_MAX_LANES=8"
    files="$rtl/cll_ram_sp.sv $rtl/cll_tx_seq.sv"
    ;;
  *)
    echo "unknown unit $unit"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# The benches reach into the property module for its counters and state
verilator --binary --timing --timescale 1ns/1ps --assert -j 2 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-ZERODLY \
  -I$rtl -Mdir "$out" -o sim $defines $params $rtl/lint.vlt dv/formal_sva/sva.vlt $rtl/cll_pkg.sv $files \
  formal/$props/cll_${props}_props.sv dv/formal_sva/cll_${props}_sva_tb.sv \
  --top-module cll_${props}_sva_tb > "$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

# A failing unit assertion does not stop the run, so that the property counts
# still come out, but it fails the run
status=0
"$out/sim" +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+10000 "$@" > "$out/sim.log" 2>&1 || status=$?
cat "$out/sim.log"
failures=$(grep -E -o 'assertion [a-z_0-9]+ failed|[a-z_0-9]+ is unknown' "$out/sim.log" | sort | uniq -c)
if [ -n "$failures" ]; then
  echo "unit assertions that failed:"
  echo "$failures"
  exit 1
fi
exit $status
