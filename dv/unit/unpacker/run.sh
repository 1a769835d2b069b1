#!/bin/sh
# Build and run the unpacker testbench at several configurations (base, or lanes8)
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
rtl=$(cd "${RTL_DIR:-rtl}" && pwd)
out=$(mkdir -p "${BUILD_DIR:-build/unpacker}" && cd "${BUILD_DIR:-build/unpacker}" && pwd)
mkdir -p "$out"
total_pass=0
total_fail=0

# run <name> <seed> [verilator arguments]; the seed also sets the random initial state
run() {
  name=$1
  seed=$2
  shift 2
  dir="$out/$name"
  echo "== $name"
  if ! verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
      --timescale 1ns/1ps -j "${VERILATOR_JOBS:-2}" -CFLAGS -O1 -GSEED="$seed" \
      -I"$rtl" --top-module tb_cll_rx_unpacker --Mdir "$dir" "$@" \
      "$rtl/cll_pkg.sv" "$rtl/cll_ram_1r1w.sv" \
      "$rtl/cll_rx_unpack_vc.sv" "$rtl/cll_rx_unpacker.sv" \
      "$root/dv/unit/unpacker/tb_cll_rx_unpacker.sv" >"$dir.build.log" 2>&1; then
    tail -20 "$dir.build.log"
    echo "FAIL $name: build"
    total_fail=$((total_fail + 1))
    return
  fi
  "$dir/Vtb_cll_rx_unpacker" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir.log" 2>&1
  status=$?
  grep -E "^(FAIL|INFO|ERROR)" "$dir.log"
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$dir.log" | tail -1)
  if [ -z "$line" ]; then
    tail -5 "$dir.log"
    echo "FAIL $name: no result line"
    total_fail=$((total_fail + 1))
    return
  fi
  echo "$line"
  pass=$(echo "$line" | cut -d' ' -f1)
  fail=$(echo "$line" | cut -d' ' -f3)
  if [ "$status" -ne 0 ] && [ "$fail" -eq 0 ]; then
    fail=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
}

case "${1:-base}" in
  base)
    run default 1
    run lanes2_vc2_slots32 2 +define+CLL_MAX_LANES=2 +define+CLL_NUM_VC=2 -GRX_VC_SLOTS=32
    run lanes8_vc8_slots64 3 +define+CLL_MAX_LANES=8 +define+CLL_NUM_VC=8 -GRX_VC_SLOTS=64
    run slots32 4 -GRX_VC_SLOTS=32
    ;;
  lanes8)
    run lanes8 5 +define+CLL_MAX_LANES=8
    run lanes8_seed6 6 +define+CLL_MAX_LANES=8
    ;;
  *)
    echo "usage: run.sh [base|lanes8]"
    exit 2
    ;;
esac

echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
