#!/usr/bin/env bash
# Line, branch and cover point coverage of the RTL: coverage.sh [build dir]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${1:-build/coverage}
seed=1
jobs=2

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done
for file in dv/coverage/exclusions.txt dv/coverage/cover_points.txt dv/coverage/cll_cover_points.sv \
  dv/coverage/coverage_hook.cpp dv/coverage/coverage_report.py dv/known_failures.list; do
  [[ -f $file ]] || { echo "coverage: $file not found"; exit 1; }
done

# Harness build, as in dv/tb/run.sh plus coverage, the cover points and the
# hook that writes the counters when a model is finalized
build() {
  local dir=$1
  shift
  mkdir -p "$dir"
  verilator --cc --exe --build -j 4 -O2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal --top-module cll_link --coverage-line --coverage-user \
    +define+CLL_MAX_LANES=4 +define+CLL_NUM_VC=4 \
    -CFLAGS "-O2 -std=c++17 -DTB_MAX_LANES=4 -DTB_NUM_VC=4 -I$root/dv/ref -I$root/sw" \
    -LDFLAGS "-Wl,--wrap=_ZN9Vcll_link5finalEv" \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
    "$@" --Mdir "$dir" -o tb_link \
    -Irtl rtl/lint.vlt rtl/cll_pkg.sv rtl/cll_gf_pkg.sv rtl/cll_link.sv -y rtl \
    dv/coverage/cll_cover_points.sv \
    dv/tb/*.cpp dv/ref/*.cpp \
    "$root/dv/coverage/coverage_hook.cpp" >"$dir/build.log" 2>&1 ||
    { tail -20 "$dir/build.log"; echo "coverage: build failed, see $dir/build.log"; return 1; }
}

start=$(date +%s)
build "$out/tb" || exit 1
build "$out/tb-reorder32" -GREORDER_DEPTH=32 -CFLAGS -DTB_REORDER_DEPTH=32 || exit 1

mapfile -t tests < <("$out/tb/tb_link" --list)
((${#tests[@]})) || { echo "coverage: the harness lists no tests"; exit 1; }
mapfile -t known < <(grep -v '^#' dv/known_failures.list | awk 'NF {print $1}')

# Each test writes its counters under runs/<test>.N.dat
rm -rf "$out/runs"
mkdir -p "$out/runs"
run_one() {
  local out=$1 seed=$2 test=$3 binary=$1/tb/tb_link
  [[ $test == reorder_overflow ]] && binary=$out/tb-reorder32/tb_link
  local begin=$SECONDS
  CLL_COVERAGE_PREFIX=$out/runs/$test "$binary" "$test" "$seed" >"$out/runs/$test.log" 2>&1
  echo "$? $((SECONDS - begin)) $test" >"$out/runs/$test.status"
}
export -f run_one
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ "$out" "$seed" {}

# Only passing tests count; a failure not listed as known fails the run
status=0
inputs=()
for test in "${tests[@]}"; do
  read -r code seconds _ 2>/dev/null <"$out/runs/$test.status" || code=missing
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/runs/$test.log" | tail -1)
  if [[ $code == 0 ]]; then
    echo "test $test: pass (${seconds} s) $summary"
    data=("$out/runs/$test".*.dat)
    if [[ -f ${data[0]} ]]; then
      inputs+=("${data[@]}")
    else
      echo "test $test: no coverage data written"
      status=1
    fi
  elif printf '%s\n' "${known[@]}" | grep -qxE "(link_)?$test"; then
    echo "test $test: FAIL, known issue, left out of the figures (${seconds:-?} s) $summary"
  else
    echo "test $test: FAIL, left out of the figures (${seconds:-?} s) $summary, log $out/runs/$test.log"
    status=1
  fi
done
((${#inputs[@]})) || { echo "coverage: no passing test"; exit 1; }

verilator_coverage --write "$out/merged.dat" "${inputs[@]}" || { echo "coverage: merge failed"; exit 1; }
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null ||
  { echo "coverage: annotate failed"; exit 1; }
echo
python3 dv/coverage/coverage_report.py "$out/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --cover-points dv/coverage/cover_points.txt || status=1
echo "annotated sources in $out/annotated, wall time $(($(date +%s) - start)) s"
exit $status
