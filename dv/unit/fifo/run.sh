#!/usr/bin/env bash
# Lane FIFO benches: run.sh [--meta] [--window PS] [--bench cdc|reset] [seed]
# --meta builds the benches with the metastability model of cll_sync
set -euo pipefail
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
bench=cdc
meta=0
window=20
while [ $# -gt 0 ]; do
  case "$1" in
    --meta) meta=1 ;;
    --window) window=$2; shift ;;
    --bench) bench=$2; shift ;;
    *) break ;;
  esac
  shift
done
seed=${1:-1}
case "$bench" in
  cdc) top=cll_fifo_cdc_tb; files="dv/unit/fifo/cll_fifo_cdc_bench.sv dv/unit/fifo/cll_fifo_cdc_tb.sv" ;;
  reset) top=cll_fifo_reset_tb; files="dv/unit/fifo/cll_fifo_reset_bench.sv dv/unit/fifo/cll_fifo_reset_tb.sv" ;;
  *) echo "unknown bench $bench"; echo "0 passed, 1 failed"; exit 1 ;;
esac
if [ "$meta" = 1 ]; then
  sync="dv/unit/fifo/cll_sync_meta_pkg.sv dv/unit/fifo/cll_sync_meta.sv +define+CLL_SYNC_META +define+CLL_SYNC_WINDOW_PS=$window"
  build=${BUILD_DIR:-build/fifo_${bench}_meta$window}
else
  sync="$rtl/cll_sync.sv"
  build=${BUILD_DIR:-build/fifo_$bench}
fi
mkdir -p "$build"

# shellcheck disable=SC2086
verilator --binary --timing --timescale 1ns/1ps --assert -j "${VERILATOR_JOBS:-2}" \
  -Wall -Wno-DECLFILENAME -Wno-ZERODLY \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  +incdir+"$rtl" -I"$rtl" --Mdir "$build" -o sim --top-module "$top" \
  "$rtl/lint.vlt" dv/unit/fifo/bench.vlt $sync "$rtl/cll_rst_sync.sv" "$rtl/cll_async_fifo.sv" \
  $files > "$build/build.log" 2>&1 ||
  { tail -30 "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

# A failing assertion inside the FIFO fails the run as well
status=0
"$build/sim" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+error+limit+1000 > "$build/sim.log" 2>&1 || status=$?
cat "$build/sim.log"
if grep -E -q 'assertion [a-z_0-9]+ failed|is unknown' "$build/sim.log"; then
  echo "FIFO assertions failed:"
  grep -E -o 'assertion [a-z_0-9]+ failed' "$build/sim.log" | sort | uniq -c
  echo "0 passed, 1 failed"
  exit 1
fi
exit $status
