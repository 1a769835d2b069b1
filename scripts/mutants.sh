#!/usr/bin/env bash
# Mutation flow. draw: add rows for one unit to the table. run: apply each row to a copy and run its test.
set -euo pipefail
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv

draw() {
  local unit=$1 count=$2 seed=$3 test=$4
  shift 4
  local list control data
  list=$(python3 scripts/mutant_ops.py candidates "$@")
  control=$(( (count + 1) / 2 ))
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

run() {
  local out=$1
  shift
  local only=" $* "
  mkdir -p "$out"
  local killed=0 survived=0 invalid=0
  while IFS=$'\t' read -r id unit kind file line old new test; do
    [[ $id == \#* || -z $id ]] && continue
    [[ $only != "  " && $only != *" $id "* ]] && continue
    local dir="$out/$id"
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r rtl "$dir/rtl"
    local current
    current=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')
    if [[ $current != "$old" ]]; then
      echo "mutant $id: line gone ($file:$line no longer reads as the table's old text)"
      invalid=$((invalid + 1))
      continue
    fi
    python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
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
    local command
    command=$(awk -v name="$test" '$1 == name {$1 = ""; print}' dv/tests.list)
    if [[ -z $command ]]; then
      echo "mutant $id: test $test not in dv/tests.list"
      survived=$((survived + 1))
      continue
    fi
    set +e
    RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" timeout 900 bash -c "$command" > "$dir/test.log" 2>&1
    local status=$?
    set -e
    if [[ $status -eq 124 ]]; then
      echo "mutant $id ($unit, $file:$line): SURVIVED, wall-clock time-out is no kill"
      survived=$((survived + 1))
    elif [[ $status -ne 0 ]]; then
      echo "mutant $id ($unit, $file:$line): killed by $test"
      killed=$((killed + 1))
    elif grep -q "^$id" dv/mutants/waived.list 2> /dev/null; then
      echo "mutant $id ($unit, $file:$line): survived, waived ($(grep "^$id" dv/mutants/waived.list | cut -f2-))"
    else
      echo "mutant $id ($unit, $file:$line): SURVIVED $test"
      survived=$((survived + 1))
    fi
  done < "$table"
  echo "mutants: $killed killed, $survived survived, $invalid do not build or lost their line"
  [[ $survived -eq 0 ]]
}

case $1 in
  draw) shift; draw "$@" ;;
  run) shift; run "${1:-build/mutants}" "${@:2}" ;;
  *) echo "usage: mutants.sh draw UNIT COUNT SEED TEST FILES... | run [DIR]"; exit 2 ;;
esac
