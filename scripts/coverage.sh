#!/usr/bin/env bash
# Line, branch and cover point coverage of the RTL from the link tests: coverage.sh [build dir]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
build=${1:-build}
mkdir -p "$build/coverage"
out=$(cd "$build/coverage" && pwd)
data=$out/data

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done
for file in dv/coverage/exclusions.txt dv/coverage/cover_points.txt dv/coverage/known_missed.list \
  dv/coverage/cll_cover_points.sv dv/coverage/coverage_hook.cpp dv/coverage/coverage_report.py \
  dv/known_failures.list dv/tests.list; do
  [[ -f $file ]] || { echo "coverage: $file not found"; exit 1; }
done

mapfile -t known < <(grep -v '^#' dv/known_failures.list | awk 'NF {print $1}')
is_known() { printf '%s\n' "${known[@]}" | grep -qx "$1"; }

# The entries of the test list that run the link harness
grep -v '^#' dv/tests.list | awk 'NF && /dv\/tb\/run\.sh/' >"$out/link.list"
[[ -s $out/link.list ]] || { echo "coverage: no link tests in dv/tests.list"; exit 1; }

# make test COVERAGE=1 leaves the counts of every link test in the data folder.
# They are used when that run had the same link entries and nothing it built
# from has changed since. Otherwise the link entries run here, with harness
# builds shared by configuration as in make test. Known failures add nothing to
# the figures, so they are not run here. Either way run.sh records lines only in
# the default top and its REORDER_DEPTH 32 variant, and cover points everywhere.
start=$(date +%s)
fresh=0
if [[ -f $data/tests.list ]] &&
  cmp -s <(sort "$out/link.list") <(grep -v '^#' "$data/tests.list" | awk 'NF && /dv\/tb\/run\.sh/' | sort) &&
  [[ -z $(find rtl dv/tb dv/ref sw dv/coverage/cll_cover_points.sv dv/coverage/coverage_hook.cpp scripts/builds.sh \
    -newer "$data/tests.list" -type f -print -quit) ]]; then
  fresh=1
fi
if ((fresh)); then
  echo "coverage: counts from the latest run of the link tests"
else
  echo "coverage: running the link tests"
  while read -r entry _; do
    is_known "$entry" && echo "entry $entry: known failure, not run"
  done <"$out/link.list"
  awk 'NR == FNR {known[$1] = 1; next} !($1 in known)' <(grep -v '^#' dv/known_failures.list) "$out/link.list" \
    >"$out/run.list"
  TEST_LIST=$out/run.list TEST_JOBS=${COVERAGE_JOBS:-2} CLL_COVERAGE=$data bash scripts/test.sh "$build" \
    >"$out/tests.log" 2>&1
  cp dv/tests.list "$data/tests.list"
fi

# Only passing tests count; a failure not listed as known fails the run
status=0
inputs=()
count=0
while read -r entry command; do
  [[ -z $entry ]] && continue
  for file in "$data/$entry".*.status; do
    if [[ ! -f $file ]]; then
      ((fresh)) || ! is_known "$entry" || continue
      echo "entry $entry: no test ran"
      status=1
      continue
    fi
    count=$((count + 1))
    name=$(basename "$file" .status)
    test=${name#"$entry".}
    read -r code <"$file"
    if [[ $code == 0 ]]; then
      dats=("$data/$name".*.dat)
      if [[ -f ${dats[0]} ]]; then
        inputs+=("${dats[@]}")
        if grep -qa $'\001t\002line' "${dats[@]}"; then
          echo "test $test ($entry): pass, lines and cover points"
        else
          echo "test $test ($entry): pass, cover points"
        fi
      else
        echo "test $test ($entry): no coverage data written"
        status=1
      fi
    elif is_known "$entry"; then
      echo "test $test ($entry): FAIL, known issue, left out of the figures"
    else
      echo "test $test ($entry): FAIL, left out of the figures"
      status=1
    fi
  done
done <"$out/link.list"
((${#inputs[@]})) || { echo "coverage: no passing test"; exit 1; }

verilator_coverage --write "$out/merged.dat" "${inputs[@]}" || { echo "coverage: merge failed"; exit 1; }
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null ||
  { echo "coverage: annotate failed"; exit 1; }
echo
python3 dv/coverage/coverage_report.py "$out/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --cover-points dv/coverage/cover_points.txt --known-missed dv/coverage/known_missed.list || status=1
echo "$count test runs, annotated sources in $out/annotated, wall time $(($(date +%s) - start)) s"
exit $status
