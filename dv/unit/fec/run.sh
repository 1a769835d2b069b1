#!/usr/bin/env bash
# FEC and CRC bench: run.sh [unit|soak] [MAX_LANES] [bench arguments]
set -euo pipefail
cd "$(dirname "$0")/../../.."
rtl=${RTL_DIR:-rtl}
mode=${1:-unit}
lanes=${2:-4}
shift $(( $# < 2 ? $# : 2 ))
build=${BUILD_DIR:-build/fec}/lanes$lanes
mkdir -p "$build"

verilator --cc --exe --build -j "${VERILATOR_JOBS:-2}" -Wno-fatal --assert \
  --x-assign unique --x-initial unique \
  +define+CLL_MAX_LANES="$lanes" +incdir+"$rtl" -I"$rtl" \
  -CFLAGS "-O2 -std=c++17 -DMAX_LANES=$lanes -I$PWD/dv/ref" \
  --Mdir "$build" --top-module cll_fec_tb -o fec_tb \
  "$rtl/cll_pkg.sv" "$rtl/cll_gf_pkg.sv" -y "$rtl" dv/unit/fec/cll_fec_tb.sv \
  dv/unit/fec/fec_tb.cpp dv/ref/cll_ref_code.cpp dv/ref/cll_ref_proto.cpp > "$build/build.log" 2>&1 ||
  { tail -30 "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

case $mode in
  unit) "$build/fec_tb" "$@" ;;
  soak) "$build/fec_tb" soak "$@" ;;
  *) echo "unknown mode $mode"; echo "0 passed, 1 failed"; exit 1 ;;
esac
