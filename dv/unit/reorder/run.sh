#!/bin/sh
# Build and run the reorder engine testbench: run.sh [REORDER_DEPTH] [MAX_LANES] [seed]
set -e
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
depth=${1:-128}
lanes=${2:-4}
seed=${3:-1}
out=${BUILD_DIR:-build/reorder}/d${depth}_l${lanes}
mkdir -p "$out"
verilator --binary --timing --timescale 1ns/1ps --assert -j "${VERILATOR_JOBS:-2}" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
  --x-assign unique --x-initial unique \
  -I$rtl -Mdir "$out" -o sim +define+CLL_MAX_LANES="$lanes" -GREORDER_DEPTH="$depth" \
  $rtl/lint.vlt dv/unit/reorder/tb.vlt \
  $rtl/cll_pkg.sv $rtl/cll_ram_1r1w.sv $rtl/cll_rx_reorder_first.sv $rtl/cll_rx_reorder_copy.sv $rtl/cll_rx_reorder_nak.sv \
  $rtl/cll_rx_reorder.sv dv/unit/reorder/tb_cll_rx_reorder.sv \
  --top-module tb_cll_rx_reorder > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }
# Registers and memories start from random contents drawn from the seed
"$out/sim" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2
