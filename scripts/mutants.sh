#!/usr/bin/env bash
# Mutation flow. draw: add rows for one unit to the table. run: apply each row to a copy and run its test.
set -euo pipefail
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waived.list
max_waivers=2

draw() {
  local unit=$1 count=$2 seed=$3 test=$4
  shift 4
  local list control data
  list=$(python3 scripts/mutant_ops.py candidates "$@")
  # MUTANT_KIND=data or control draws one kind only, to even out the table
  case ${MUTANT_KIND:-} in
    data) control=0 ;;
    control) control=$count ;;
    *) control=$(( (count + 1) / 2 )) ;;
  esac
  data=$(( count - control ))
  {
    { grep '^control' <<< "$list" || true; } | shuf -n "$control" --random-source=<(yes "$seed$unit")
    { grep '^data' <<< "$list" || true; } | shuf -n "$data" --random-source=<(yes "$seed$unit")
  } | while IFS=$'\t' read -r kind file line; do
    id=$(( $(grep -vc '^#' "$table" || true) + 1 ))
    pair=$(python3 scripts/mutant_ops.py fault "$file" "$line")
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$pair" "$test" >> "$table"
  done
}

# Line that now holds a row's old text. Edits above it move it, so we take the
# copy nearest the recorded line, and print nothing when the text is gone.
locate() {
  local file=$1 line=$2 old=$3
  python3 - "$file" "$line" "$old" <<'PY'
import sys
path, number, old = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
hits = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
if hits:
    print(min(hits, key=lambda hit: (abs(hit - number), hit)))
PY
}

test_command() {
  awk -v name="$1" '$1 == name {$1 = ""; print}' dv/tests.list
}

# Runs one test against an RTL copy; prints the exit status
run_test() {
  local name=$1 rtl=$2 build=$3 log=$4 command status
  command=$(test_command "$name")
  set +e
  RTL_DIR="$rtl" BUILD_DIR="$build" timeout 900 bash -c "$command" > "$log" 2>&1
  status=$?
  set -e
  echo "$status"
}

run() {
  local out=$1
  shift
  local only=" $* "
  mkdir -p "$out"
  local killed=0 survived=0 invalid=0 waived=0

  if [[ $(grep -vc '^#' "$waivers" 2> /dev/null || true) -gt $max_waivers ]]; then
    echo "mutants: more than $max_waivers waivers in $waivers"
    exit 1
  fi

  # A kill counts only against a test that passes on the unchanged RTL
  local tests name status
  tests=$(awk -F'\t' -v only="$only" '$1 !~ /^#/ && $1 != "" && (only == "  " || index(only, " " $1 " ")) {print $8}' "$table" | sort -u)
  declare -A baseline
  rm -rf "$out/base"
  mkdir -p "$out/base"
  cp -r rtl "$out/base/rtl"
  for name in $tests; do
    if [[ -z $(test_command "$name") ]]; then
      baseline[$name]="missing from dv/tests.list"
      continue
    fi
    status=$(run_test "$name" "$out/base/rtl" "$out/base/build_$name" "$out/base/$name.log")
    if [[ $status -eq 0 ]]; then
      baseline[$name]=pass
    elif [[ $status -eq 124 ]]; then
      baseline[$name]="timed out on the unchanged RTL"
    else
      baseline[$name]="fails on the unchanged RTL, see $out/base/$name.log"
    fi
    echo "baseline $name: ${baseline[$name]}"
  done

  while IFS=$'\t' read -r id unit kind file line old new test; do
    [[ $id == \#* || -z $id ]] && continue
    [[ $only != "  " && $only != *" $id "* ]] && continue
    local dir="$out/$id"
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r rtl "$dir/rtl"
    local at
    at=$(locate "$dir/$file" "$line" "$old")
    if [[ -z $at ]]; then
      echo "mutant $id: line gone ($file no longer holds the table's old text)"
      invalid=$((invalid + 1))
      continue
    fi
    [[ $at != "$line" ]] && echo "mutant $id: $file:$line has moved to line $at"
    python3 - "$dir/$file" "$at" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
    local module
    module=$(basename "$file" .sv)
    if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module "$module" \
        -I"$dir/rtl" "$dir/rtl/cll_pkg.sv" "$dir/rtl/cll_gf_pkg.sv" "$dir/$file" -y "$dir/rtl" \
        > "$dir/lint.log" 2>&1; then
      echo "mutant $id: does not build"
      invalid=$((invalid + 1))
      continue
    fi
    if [[ ${baseline[$test]} != pass ]]; then
      echo "mutant $id ($unit, $file:$at): SURVIVED, not judged because $test ${baseline[$test]}"
      survived=$((survived + 1))
      continue
    fi
    status=$(run_test "$test" "$dir/rtl" "$dir/build" "$dir/test.log")
    if [[ $status -eq 124 ]]; then
      echo "mutant $id ($unit, $file:$at): SURVIVED, wall-clock time-out is no kill"
      survived=$((survived + 1))
    elif [[ $status -ne 0 ]]; then
      echo "mutant $id ($unit, $file:$at): killed by $test"
      killed=$((killed + 1))
    elif grep -q "^$id"$'\t' "$waivers" 2> /dev/null; then
      echo "mutant $id ($unit, $file:$at): survived, waived ($(grep "^$id"$'\t' "$waivers" | cut -f2-))"
      waived=$((waived + 1))
    else
      echo "mutant $id ($unit, $file:$at): SURVIVED $test"
      survived=$((survived + 1))
    fi
  done < "$table"
  echo "mutants: $killed killed, $survived survived, $waived waived, $invalid do not build or lost their line"
  [[ $survived -eq 0 ]]
}

case $1 in
  draw) shift; draw "$@" ;;
  run) shift; run "${1:-build/mutants}" "${@:2}" ;;
  *) echo "usage: [MUTANT_KIND=data|control] mutants.sh draw UNIT COUNT SEED TEST FILES... | run [DIR] [ID...]"; exit 2 ;;
esac
