#!/usr/bin/env bash
# Runs every test in dv/tests.list; tests named in dv/known_failures.list may fail without failing the run
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
jobs=${TEST_JOBS:-$(( ($(nproc) + 1) / 2 ))}
mkdir -p "$build/logs" "$build/results"
rm -f "$build/results/"*

# One test: its log, and a result line for the summary. Harness builds are
# shared by configuration under harness/.
run_one() {
  local build=$1 name=$2 command=$3
  local log="$build/logs/$name.log"
  local start result
  start=$(date +%s)
  if BUILD_DIR="$build/$name" TB_BUILD_ROOT="$build/harness" bash -c "$command" > "$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  echo "$result $(( $(date +%s) - start ))" > "$build/results/$name"
}
export -f run_one

grep -v '^#' dv/tests.list | awk 'NF' | while read -r name command; do
  printf '%s\0%s\0' "$name" "$command"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"' "$build"

mapfile -t known < <(grep -v '^#' dv/known_failures.list | awk 'NF {print $1}')
is_known() {
  local entry
  for entry in "${known[@]}"; do
    [[ $entry == "$1" ]] && return 0
  done
  return 1
}

passed=0
failed=0
known_failed=0
while read -r name command; do
  [[ -z $name || $name == \#* ]] && continue
  log="$build/logs/$name.log"
  if [[ ! -f $build/results/$name ]]; then
    echo "test $name: FAIL, no result"
    failed=$((failed + 1))
    continue
  fi
  read -r result seconds < "$build/results/$name"
  summary=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 || true)
  grep -E '^(MEASURED|PASS (fill|goodput|latency|receive latency|slot fill)|FAIL (fill|goodput|latency))' "$log" | sed "s/^/    $name: /" || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    note=""
    is_known "$name" && note=", listed as a known failure and now passing"
    echo "test $name: pass (${seconds} s) $summary$note"
  elif is_known "$name"; then
    known_failed=$((known_failed + 1))
    echo "test $name: FAIL, known issue (${seconds} s) $summary, log $log"
  else
    failed=$((failed + 1))
    echo "test $name: FAIL (${seconds} s) $summary, log $log"
    tail -20 "$log" | sed 's/^/    /'
  fi
done < dv/tests.list

echo "known failures, listed in dv/known_failures.list and not counted below: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
