#!/usr/bin/env bash
# Build the two-instance link harness and run tests: run.sh <test[,test...]|all> [seed] [--trace]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
rtl=${RTL_DIR:-rtl}
lanes=${CLL_MAX_LANES:-4}
channels=${CLL_NUM_VC:-4}
jobs=${VERILATOR_JOBS:-2}
test_name=${1:-all}
seed=${2:-1}
[[ $seed == --trace ]] && seed=1
trace=0
[[ " $* " == *" --trace "* ]] && trace=1

# A folder here builds with coverage and writes each test's counts into it. Line
# coverage slows the build and each run, so by default only the default top and
# its REORDER_DEPTH 32 variant record lines, and every other configuration records
# the cover points alone. CLL_COVERAGE_LINES=all records lines everywhere.
coverage=${CLL_COVERAGE:-}
coverage_lines=${CLL_COVERAGE_LINES:-default}
[[ $coverage_lines =~ ^(default|all)$ ]] || { echo "CLL_COVERAGE_LINES must be default or all"; echo "0 passed, 1 failed"; exit 1; }

# Top parameters as NAME=VALUE lists: CLL_PARAMS for both ends, and
# CLL_PARAMS_B for B alone, which then comes from a model of its own
read -r -a params <<<"${CLL_PARAMS:-}"
read -r -a params_b <<<"${CLL_PARAMS_B:-}"

# CLL_BUILD names one of the shipped builds instead
source scripts/builds.sh
if [[ -n ${CLL_BUILD:-} ]]; then
  [[ -v BUILD_DEFINES[$CLL_BUILD] ]] || { echo "no build named $CLL_BUILD"; echo "0 passed, 1 failed"; exit 1; }
  for define in ${BUILD_DEFINES[$CLL_BUILD]}; do
    case $define in
      CLL_MAX_LANES=*) lanes=${define#*=} ;;
      CLL_NUM_VC=*) channels=${define#*=} ;;
    esac
  done
  read -r -a shipped <<<"${BUILD_PARAMS[$CLL_BUILD]}"
  params=("${shipped[@]}" "${params[@]}")
fi

# Tests that share a configuration share one build, under TB_BUILD_ROOT when
# make test gives one, so parallel tests wait on a lock for the first to build
build_root=${TB_BUILD_ROOT:-${BUILD_DIR:-build/tb}}

# Verilator overrides, or with a define prefix the harness defines, of a parameter list
param_args() {
  local prefix=$1
  shift
  local item
  for item in "$@"; do
    if [[ $prefix == - ]]; then
      printf '%s\n' "-G$item"
    else
      printf '%s\n' -CFLAGS "-DTB_$prefix${item%%=*}=${item#*=}"
    fi
  done
}

# The shipped build that a configuration is, if any
shipped_name() {
  ((${#params_b[@]})) && return
  local name define build_lanes build_channels
  for name in "${BUILDS[@]}"; do
    build_lanes=4
    build_channels=4
    for define in ${BUILD_DEFINES[$name]}; do
      case $define in
        CLL_MAX_LANES=*) build_lanes=${define#*=} ;;
        CLL_NUM_VC=*) build_channels=${define#*=} ;;
      esac
    done
    if [[ $lanes == "$build_lanes" && $channels == "$build_channels" && "$*" == "$(echo ${BUILD_PARAMS[$name]})" ]]; then
      echo "$name"
      return
    fi
  done
}

# Coverage options of a configuration
cover_options() {
  [[ -n $coverage ]] || return 0
  local item lines=1
  if [[ $coverage_lines == default ]]; then
    [[ $lanes == 4 && $channels == 4 ]] && ((${#params_b[@]} == 0)) || lines=0
    for item in "$@"; do
      [[ $item == REORDER_DEPTH=32 ]] || lines=0
    done
  fi
  ((lines)) && printf '%s\n' --coverage-line
  printf '%s\n' --coverage-user dv/coverage/cll_cover_points.sv
}

# build <parameters of both ends...>, prints the binary
build() {
  local list=("$@")
  local cover_args=()
  mapfile -t cover_args < <(cover_options "${list[@]}")
  local key="l${lanes}_vc$channels"
  local item
  for item in "${list[@]}"; do key+="_${item,,}"; done
  ((${#params_b[@]})) && key+="_b"
  for item in "${params_b[@]}"; do key+="_${item,,}"; done
  key=${key//=/}
  key=${key//_depth/d}
  # An RTL copy other than rtl/ never shares a build with it
  [[ $rtl != rtl ]] && key+="_$(printf '%s' "$rtl" | md5sum | cut -c1-8)"
  ((trace)) && key+="-trace"
  [[ -n $coverage ]] && key+="-cov"
  [[ " ${cover_args[*]} " == *" --coverage-line "* ]] && key+="line"
  mkdir -p "$build_root"
  local dir
  dir=$(cd "$build_root" && pwd)/$key
  mkdir -p "$dir"

  local common=(-O2 --assert --x-assign unique --x-initial unique -Wno-fatal --top-module cll_link
    +define+CLL_MAX_LANES="$lanes" +define+CLL_NUM_VC="$channels"
    -CFLAGS "-O2 -std=c++17 -DTB_MAX_LANES=$lanes -DTB_NUM_VC=$channels -I$root/dv/ref -I$root/sw"
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"
    -I"$rtl" "$rtl/lint.vlt" "$rtl/cll_pkg.sv" "$rtl/cll_gf_pkg.sv" "$rtl/cll_link.sv" -y "$rtl"
    "$root/dv/formal_sva/cll_link_mutant_rules.sv")
  local extra=()
  ((trace)) && extra+=(--trace-fst -CFLAGS -DTB_TRACE)
  mapfile -t -O "${#extra[@]}" extra < <(param_args - "${list[@]}")
  mapfile -t -O "${#extra[@]}" extra < <(param_args "" "${list[@]}")

  (
    flock 9
    # B's own model, a library with its own class prefix linked into the harness
    if ((${#params_b[@]})); then
      local b_args=()
      ((trace)) && b_args+=(--trace-fst)
      mapfile -t -O "${#b_args[@]}" b_args < <(param_args - "${params_b[@]}")
      mkdir -p "$dir/b"
      verilator --cc --build -j "$jobs" "${common[@]}" "${cover_args[@]}" "${b_args[@]}" --prefix Vcll_link_b --Mdir "$dir/b" \
        >"$dir/b/build.log" 2>&1 || { tail -40 "$dir/b/build.log" >&2; exit 1; }
      mapfile -t -O "${#extra[@]}" extra < <(param_args B_ "${params_b[@]}")
      extra+=(-CFLAGS "-DTB_MODEL_B -I$dir/b" "$dir/b/Vcll_link_b__ALL.a")
    fi
    local hook=()
    if [[ -n $coverage ]]; then
      hook=(-LDFLAGS "-Wl,--wrap=_ZN9Vcll_link5finalEv" "$root/dv/coverage/coverage_hook.cpp")
      local shipped
      shipped=$(shipped_name "${list[@]}")
      [[ -z $shipped ]] || hook+=(-CFLAGS "-DTB_BUILD_NAME=$shipped")
    fi
    verilator --cc --exe --build -j "$jobs" "${common[@]}" "${cover_args[@]}" "${extra[@]}" --Mdir "$dir" -o tb_link \
      dv/tb/*.cpp dv/ref/*.cpp "${hook[@]}" \
      >"$dir/build.log" 2>&1 || { tail -40 "$dir/build.log" >&2; exit 1; }
  ) 9>"$dir.lock" || { echo "build failed: $dir" >&2; return 1; }
  echo "$dir/tb_link"
}

IFS=, read -r -a tests <<<"$test_name"
default=
if [[ $test_name == all || ! $test_name =~ ^(reorder_overflow|regs_top_reorder|burst_naks_lost_overflow)$ ]]; then
  default=$(build "${params[@]}") || { echo "0 passed, 1 failed"; exit 1; }
fi
[[ $test_name == all ]] && mapfile -t tests < <("$default" --list)

run_flags=()
((trace)) && run_flags=(--trace)
status=0
for test in "${tests[@]}"; do
  binary=$default
  # Reorder overflow needs a receiver smaller than the sender's window, so
  # without one in the configuration both ends get REORDER_DEPTH 32
  if [[ $test =~ ^(reorder_overflow|regs_top_reorder|burst_naks_lost_overflow)$ && " ${params[*]} ${params_b[*]} " != *" REORDER_DEPTH="* ]]; then
    binary=$(build "${params[@]}" REORDER_DEPTH=32) || {
      echo "0 passed, 1 failed"
      status=1
      continue
    }
  elif [[ -z $binary ]]; then
    binary=$(build "${params[@]}") || { echo "0 passed, 1 failed"; exit 1; }
  fi
  # Run in the build folder, which is where a trace lands
  prefix=
  [[ -n $coverage ]] && mkdir -p "$coverage" && prefix=$coverage/$(basename "${BUILD_DIR:-tb}").$test
  code=0
  (cd "$(dirname "$binary")" && CLL_COVERAGE_PREFIX=$prefix ./tb_link "$test" "$seed" "${run_flags[@]}") || code=$?
  ((code == 0)) || status=1
  [[ -z $prefix ]] || echo "$code" >"$prefix.status"
done
exit $status
