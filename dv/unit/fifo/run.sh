#!/usr/bin/env bash
# Lane FIFO clock domain crossing bench: run.sh [seed]
set -euo pipefail
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
seed=${1:-1}
build=${BUILD_DIR:-build/fifo}
mkdir -p "$build"

verilator --binary --timing --timescale 1ns/1ps --assert -j "${VERILATOR_JOBS:-2}" \
  -Wall -Wno-DECLFILENAME -Wno-ZERODLY \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  +incdir+"$rtl" -I"$rtl" --Mdir "$build" -o sim --top-module cll_fifo_cdc_tb \
  "$rtl/lint.vlt" dv/unit/fifo/bench.vlt "$rtl/cll_sync.sv" "$rtl/cll_rst_sync.sv" "$rtl/cll_async_fifo.sv" \
  dv/unit/fifo/cll_fifo_cdc_bench.sv dv/unit/fifo/cll_fifo_cdc_tb.sv \
  > "$build/build.log" 2>&1 ||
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
