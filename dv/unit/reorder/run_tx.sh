#!/bin/sh
# Build and run the sequencer testbench from random initial state: run_tx.sh [REPLAY_DEPTH] [MAX_LANES] [SEED]
set -e
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
depth=${1:-32}
lanes=${2:-4}
seed=${3:-1}
out=${BUILD_DIR:-build/reorder}/tx_d${depth}_l${lanes}
mkdir -p "$out"
verilator --binary --timing --timescale 1ns/1ps --assert -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  --x-assign unique --x-initial unique \
  -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -I$rtl -Mdir "$out" -o sim +define+CLL_MAX_LANES="$lanes" \
  -GREPLAY_DEPTH="$depth" $rtl/lint.vlt dv/unit/reorder/tb.vlt \
  $rtl/cll_pkg.sv $rtl/cll_ram_sp.sv $rtl/cll_tx_seq.sv dv/unit/reorder/tb_cll_tx_seq.sv \
  --top-module tb_cll_tx_seq > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }
echo "random initial state, seed $seed"
"$out/sim" +verilator+seed+"$seed" +verilator+rand+reset+2
