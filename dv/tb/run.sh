#!/usr/bin/env bash
# Build the two-instance link harness and run tests: run.sh <test[,test...]|all> [seed] [--trace]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
rtl=${RTL_DIR:-rtl}
base=${BUILD_DIR:-build/tb}
lanes=${CLL_MAX_LANES:-4}
channels=${CLL_NUM_VC:-4}
test_name=${1:-all}
seed=${2:-1}
[[ $seed == --trace ]] && seed=1
trace=0
[[ " $* " == *" --trace "* ]] && trace=1

# build <dir> [extra verilator arguments]
build() {
  local dir=$1
  shift
  local extra=("$@")
  if ((trace)); then
    dir=$dir-trace
    extra+=(--trace-fst -CFLAGS -DTB_TRACE)
  fi
  mkdir -p "$dir"
  verilator --cc --exe --build -j "${VERILATOR_JOBS:-2}" -O2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal --top-module cll_link \
    +define+CLL_MAX_LANES="$lanes" +define+CLL_NUM_VC="$channels" \
    -CFLAGS "-O2 -std=c++17 -DTB_MAX_LANES=$lanes -DTB_NUM_VC=$channels -I$root/dv/ref -I$root/sw" \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
    "${extra[@]}" --Mdir "$dir" -o tb_link \
    -I"$rtl" "$rtl/lint.vlt" "$rtl/cll_pkg.sv" "$rtl/cll_gf_pkg.sv" "$rtl/cll_link.sv" -y "$rtl" \
    dv/tb/harness.cpp dv/tb/wire_monitor.cpp dv/tb/link_pair.cpp dv/tb/tests.cpp dv/ref/*.cpp \
    >"$dir/build.log" 2>&1 || { tail -40 "$dir/build.log" >&2; echo "build failed: $dir" >&2; return 1; }
  echo "$dir/tb_link"
}

IFS=, read -r -a tests <<<"$test_name"
default=
if [[ $test_name == all || $test_name != reorder_overflow ]]; then
  default=$(build "$base") || { echo "0 passed, 1 failed"; exit 1; }
fi
[[ $test_name == all ]] && mapfile -t tests < <("$default" --list)

run_flags=()
((trace)) && run_flags=(--trace)
status=0
for test in "${tests[@]}"; do
  binary=$default
  # Reorder overflow needs a receiver smaller than the sender's window
  if [[ $test == reorder_overflow ]]; then
    binary=$(build "$base-reorder32" -GREORDER_DEPTH=32 -CFLAGS -DTB_REORDER_DEPTH=32) || {
      echo "0 passed, 1 failed"
      status=1
      continue
    }
  fi
  # Run in the build folder, which is where a trace lands
  (cd "$(dirname "$binary")" && ./tb_link "$test" "$seed" "${run_flags[@]}") || status=1
done
exit $status
