#!/bin/sh
# Build and run the packer and credit manager unit testbench.
# Usage: [NUM_VC=n] dv/unit/packer/run.sh [+seed=N] [test ...]
# Builds: RX_VC_SLOTS 512 and 32 with two flit buffers a channel, and 512 with four
set -u
cd "$(dirname "$0")/../../.." || exit 1
out=${BUILD_DIR:-build/packer}
rtl=${RTL_DIR:-rtl}
jobs=${JOBS:-4}
num_vc=${NUM_VC:-4}
sources="$rtl/cll_pkg.sv $rtl/cll_tx_pack_lane.sv $rtl/cll_tx_pack_grant.sv $rtl/cll_tx_packer.sv $rtl/cll_credit_mgr.sv
  dv/unit/packer/cll_packer_tb.sv dv/unit/packer/tb_packer.cpp"

build() {
  verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
    -Wno-fatal -I"$rtl" +define+CLL_NUM_VC="$num_vc" -GRX_VC_SLOTS="$slots" -GBUFFERS="$buffers" \
    -CFLAGS "-O2 -DTB_NUM_VC=$num_vc -DTB_RX_VC_SLOTS=$slots" \
    --top-module cll_packer_tb -Mdir "$out/$name" -o tb_packer $sources \
    > "$out/build_$name.log" 2>&1
}

plusargs=""
for arg in "$@"; do
  case $arg in
    +*) plusargs="$plusargs $arg" ;;
  esac
done

mkdir -p "$out"
passed=0
failed=0
for build_args in "512 2" "32 2" "512 4"; do
  slots=${build_args% *}
  buffers=${build_args#* }
  name=vc${num_vc}_rx$slots
  [ "$buffers" = 2 ] || name=${name}_buf$buffers
  if ! build; then
    echo "build with RX_VC_SLOTS $slots and BUFFERS $buffers failed, see $out/build_$name.log"
    failed=$((failed + 1))
    continue
  fi
  # The fill cases are defined for four channels
  if [ "$slots" = 512 ] && [ "$num_vc" = 4 ]; then
    tests="$*"
  else
    tests="$plusargs random"
  fi
  # shellcheck disable=SC2086
  "$out/$name/tb_packer" $tests | tee "$out/run_$name.log"
  line=$(tail -n 1 "$out/run_$name.log")
  case "$line" in
    *" passed, "*" failed")
      passed=$((passed + ${line%% passed*}))
      rest=${line#* passed, }
      failed=$((failed + ${rest%% failed}))
      ;;
    *)
      echo "RX_VC_SLOTS $slots, BUFFERS $buffers run ended without a result line"
      failed=$((failed + 1))
      ;;
  esac
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
