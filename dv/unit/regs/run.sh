#!/bin/sh
# Build and run the register testbench at several configurations
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
rtl=$(cd "${RTL_DIR:-rtl}" && pwd)
out=$(mkdir -p "${BUILD_DIR:-build/regs}" && cd "${BUILD_DIR:-build/regs}" && pwd)
mkdir -p "$out"
total_pass=0
total_fail=0

# run <name> <lanes> <channels> <seed>; the seed sets the random initial state
run() {
  name=$1
  lanes=$2
  vcs=$3
  seed=$4
  dir="$out/$name"
  echo "== $name"
  if ! verilator --cc --exe --build --assert --x-assign unique --x-initial unique -Wall -Wno-fatal \
      -j "${VERILATOR_JOBS:-2}" \
      +define+CLL_MAX_LANES="$lanes" +define+CLL_NUM_VC="$vcs" \
      -CFLAGS "-O1 -I$root/sw -DCLL_MAX_LANES=$lanes -DCLL_NUM_VC=$vcs" \
      -I"$rtl" --top-module tb_cll_regs --Mdir "$dir" \
      "$rtl/cll_pkg.sv" "$rtl/cll_regs_log.sv" "$rtl/cll_regs.sv" \
      "$root/dv/unit/regs/tb_cll_regs.sv" "$root/dv/unit/regs/tb_cll_regs.cpp" \
      >"$dir.build.log" 2>&1; then
    tail -20 "$dir.build.log"
    echo "FAIL $name: build"
    total_fail=$((total_fail + 1))
    return
  fi
  "$dir/Vtb_cll_regs" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir.log" 2>&1
  status=$?
  grep -E "^(FAIL|  )" "$dir.log"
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

# The header and the document are written separately and must agree
if python3 "$root/dv/unit/regs/check_header.py"; then
  total_pass=$((total_pass + 1))
else
  echo "FAIL header and doc/registers.rst disagree"
  total_fail=$((total_fail + 1))
fi

run default 4 4 1
run lanes8_vc8 8 8 2
run lanes2_vc2 2 2 3

echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
