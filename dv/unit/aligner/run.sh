#!/usr/bin/env bash
# Aligner and de-striping bench: run.sh [MAX_LANES] [seed]
set -euo pipefail
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
lanes=${1:-4}
seed=${2:-1}
build=${BUILD_DIR:-build/aligner}/lanes$lanes
mkdir -p "$build"

verilator --cc --exe --build -j "${VERILATOR_JOBS:-2}" --assert \
  --x-assign unique --x-initial unique \
  +define+CLL_MAX_LANES="$lanes" +incdir+"$rtl" -I"$rtl" \
  -CFLAGS "-O2 -std=c++17 -DMAX_LANES=$lanes" \
  --Mdir "$build" --top-module cll_aligner_tb -o aligner_tb \
  "$rtl/cll_pkg.sv" -y "$rtl" dv/unit/aligner/cll_aligner_tb.sv dv/unit/aligner/aligner_tb.cpp \
  > "$build/build.log" 2>&1 ||
  { tail -30 "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

"$build/aligner_tb" "$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
