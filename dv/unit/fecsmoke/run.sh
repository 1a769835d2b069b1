#!/usr/bin/env bash
# CRC and FEC smoke test at MAX_LANES 2, 4 and 8: run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."
seed=${1:-1}
build=build/fecsmoke
mkdir -p "$build"

if ! python3 dv/unit/fecsmoke/gen_vectors.py --out "$build" --seed "$seed" --tx 200 --rx 800; then
  echo "0 passed, 1 failed"
  exit 1
fi

rtl="rtl/cll_pkg.sv rtl/cll_gf_pkg.sv rtl/cll_ram_1r1w.sv rtl/cll_crc64_gen.sv rtl/cll_crc64_chk.sv
  rtl/cll_fec_enc.sv rtl/cll_fec_syndrome.sv rtl/cll_fec_solver.sv rtl/cll_fec_chien.sv
  rtl/cll_fec_forney.sv rtl/cll_fec_dec.sv rtl/cll_fec_err_beat.sv rtl/cll_rx_decode.sv"

passed=0
failed=0
for lanes in 2 4 8; do
  out="$build/lanes$lanes"
  mkdir -p "$out"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${VERILATOR_JOBS:-2}" \
      --x-assign unique --x-initial unique +define+CLL_MAX_LANES="$lanes" -Irtl \
      --Mdir "$out" --top-module tb_fecsmoke -o tb -GDIR="\"$build\"" \
      $rtl dv/unit/fecsmoke/tb_fecsmoke.sv > "$out/build.log" 2>&1; then
    tail -20 "$out/build.log"
    echo "MAX_LANES $lanes: build failed"
    failed=$((failed + 1))
    continue
  fi
  "$out/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$out/run.log" 2>&1
  status=$?
  grep -E "FAIL|latency|Error|error" "$out/run.log" | head -20
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" | tail -1)
  if [[ -z $line || $status -ne 0 ]]; then
    echo "MAX_LANES $lanes: no result line or exit status $status"
    failed=$((failed + 1))
    continue
  fi
  echo "MAX_LANES $lanes: $line"
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
