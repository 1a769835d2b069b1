#!/usr/bin/env bash
# Model-checks the Murphi protocol models with rumur (outside CI)
set -euo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/model}
mkdir -p "$out"
if ! command -v rumur > /dev/null; then
  apt-get install -y rumur > /dev/null || { echo "model: rumur not available"; exit 1; }
fi

status=0
for model in dv/model/*.m; do
  name=$(basename "$model" .m)
  # unpacked states and a large first allocation trade memory for speed
  rumur --threads "${MODEL_THREADS:-0}" --pack-state off --set-capacity 268435456 \
    "$model" --output "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    echo "model $name: $(grep -oE '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$out/$name.log" | tail -1)"
    echo "model $name: no error found"
  else
    echo "model $name: FAILED or ran past five minutes (see $out/$name.log)"
    tail -30 "$out/$name.log"
    status=1
  fi
done
exit $status
