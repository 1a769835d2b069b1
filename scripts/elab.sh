#!/usr/bin/env bash
# Yosys reads the whole design: no latch, loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/elab}
mkdir -p "$out"
command -v yosys > /dev/null || { echo "elab: yosys not found"; exit 1; }
files=$(grep -v '^+incdir' rtl/cll_link.f | tr '\n' ' ')

yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS -I rtl --top cll_link $files
  hierarchy -check -top cll_link
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  flatten
  opt_clean
  check -assert
" || { echo "elab: FAILED (see $out/yosys.log)"; exit 1; }
echo "elab: no latch, loop, undriven or multiply driven net"
