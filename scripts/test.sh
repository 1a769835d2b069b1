#!/usr/bin/env bash
# Runs every test in dv/tests.list; tests named in dv/known_failures.list may fail without failing the run
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
mkdir -p "$build/logs"

mapfile -t known < <(grep -v '^#' dv/known_failures.list | awk 'NF {print $1}')
is_known() {
  local name=$1
  for entry in "${known[@]}"; do
    [[ $entry == "$name" ]] && return 0
  done
  return 1
}

passed=0
failed=0
known_failed=0
while read -r name command; do
  [[ -z $name || $name == \#* ]] && continue
  log="$build/logs/$name.log"
  start=$(date +%s)
  if BUILD_DIR="$build/$name" bash -c "$command" > "$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  seconds=$(( $(date +%s) - start ))
  summary=$(grep -E '^[A-Za-z_ ]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 || true)
  grep -E '^(MEASURED|measured)' "$log" || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    if is_known "$name"; then
      echo "test $name: pass (${seconds} s) $summary, listed as a known failure and now passing"
    else
      echo "test $name: pass (${seconds} s) $summary"
    fi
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
