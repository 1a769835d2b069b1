#!/usr/bin/env bash
# Reference model checks; an optional argument replays a vector seed
set -euo pipefail
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/ref}
mkdir -p "$build"

g++ -std=c++17 -O2 -Wall -Wextra -Idv/ref dv/ref/cll_ref_code.cpp dv/ref/cll_ref_proto.cpp \
  dv/unit/ref/ref_test.cpp -o "$build/ref_test"
"$build/ref_test" "$build/rs_vectors.txt" dv/ref/check_rs.py "$@"
