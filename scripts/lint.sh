#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/builds.sh
for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found"; exit 1; }
done

failed=0
for build in "${BUILDS[@]}"; do
  vl_args=()
  sl_args=()
  for define in ${BUILD_DEFINES[$build]}; do
    vl_args+=("+define+$define")
    sl_args+=("-D" "$define")
  done
  for param in ${BUILD_PARAMS[$build]}; do
    vl_args+=("-G$param")
    sl_args+=("-G" "$param")
  done

  if verilator --lint-only -Wall --top-module cll_link rtl/lint.vlt -f rtl/cll_link.f "${vl_args[@]}"; then
    echo "lint verilator $build: clean"
  else
    echo "lint verilator $build: FAILED"
    failed=1
  fi

  if slang -q --top cll_link -f rtl/cll_link.f "${sl_args[@]}"; then
    echo "lint slang $build: clean"
  else
    echo "lint slang $build: FAILED"
    failed=1
  fi
done
exit $failed
