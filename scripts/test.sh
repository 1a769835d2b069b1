#!/usr/bin/env bash
# Runs every test in a list (dv/tests.list unless TEST_LIST names another); tests
# named in its known-failure list (KNOWN_FAILURES) may fail without failing the run
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
jobs=${TEST_JOBS:-$(( ($(nproc) + 1) / 2 ))}
list=${TEST_LIST:-dv/tests.list}
known_list=${KNOWN_FAILURES:-dv/known_failures.list}
mkdir -p "$build/logs" "$build/results"
rm -f "$build/results/"*

# With CLL_COVERAGE set to a folder, the link tests record coverage there for make coverage
CLL_COVERAGE=${CLL_COVERAGE:-}
if [[ -n $CLL_COVERAGE ]]; then
  mkdir -p "$CLL_COVERAGE"
  CLL_COVERAGE=$(cd "$CLL_COVERAGE" && pwd)
  export CLL_COVERAGE
  rm -rf "$CLL_COVERAGE"
  mkdir -p "$CLL_COVERAGE"
fi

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

# Start order from dv/tests.order, with entries it does not name first
order=dv/tests.order
[[ -f $order ]] || order=/dev/null
grep -v '^#' "$list" | awk 'NF' |
  awk 'FILENAME != "-" { if (NF && $1 !~ /^#/) rank[$1] = FNR; next }
    { print ($1 in rank ? rank[$1] : 0) "\t" $0 }' "$order" - |
  sort -s -n -k1,1 | cut -f2- | while read -r name command; do
  printf '%s\0%s\0' "$name" "$command"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"' "$build"

mapfile -t known < <(grep -v '^#' "$known_list" | awk 'NF {print $1}')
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
done < "$list"

# The list that ran marks the coverage data complete
[[ -z $CLL_COVERAGE ]] || cp "$list" "$CLL_COVERAGE/tests.list"

echo "known failures, listed in $known_list and not counted below: $known_failed"
echo "$passed passed, $failed failed"
if [[ $((passed + failed + known_failed)) -eq 0 ]]; then
  echo "no test ran"
  exit 1
fi
[[ $failed -eq 0 ]]
