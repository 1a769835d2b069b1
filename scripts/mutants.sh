#!/usr/bin/env bash
# Mutation flow. draw: add rows for one unit to the table. run: apply each row to a copy and run its test.
set -euo pipefail
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waived.list
survivors=dv/mutants/survivors.list
proved=dv/mutants/proved.list
max_waivers=2

draw() {
  local unit=$1 count=$2 seed=$3 test=$4
  shift 4
  local list control data
  list=$(python3 scripts/mutant_ops.py candidates --table "$table" "$@")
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
    # Rows leave the table, so the next id follows the highest one, not the count
    id=$(( $(awk -F'\t' '$1 ~ /^m[0-9]+$/ && substr($1, 2) + 0 > top {top = substr($1, 2) + 0} END {print top + 0}' "$table") + 1 ))
    pair=$(python3 scripts/mutant_ops.py fault "$file" "$line")
    # Two lines of one draw can read the same
    if awk -F'\t' -v file="$file" -v old="${pair%%$'\t'*}" '$4 == file && $6 == old {found = 1} END {exit !found}' "$table"; then
      echo "draw: $file:$line reads the same as a row drawn just now, not added" >&2
      continue
    fi
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$pair" "$test" >> "$table"
  done
}

# Line that now holds a row's old text. Edits above it move it. When the file
# holds the text as many times as it did when the row was drawn (from git), we
# take the copy with the same rank, else the copy nearest the recorded line,
# and print nothing when the text is gone.
locate() {
  local file=$1 line=$2 old=$3 drawn=${4:-}
  python3 - "$file" "$line" "$old" "$drawn" <<'PY'
import sys
path, number, old, drawn = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
then = []
if drawn:
    then = [i + 1 for i, text in enumerate(open(drawn).read().split("\n")) if text.strip() == old]
if hits and number in then and len(then) == len(hits):
    print(hits[then.index(number)])
elif hits:
    print(min(hits, key=lambda hit: (abs(hit - number), hit)))
PY
}

# The file as it was when a row was drawn, from the commit that added the row
drawn_copy() {
  local id=$1 file=$2 out=$3 commit
  git rev-parse --git-dir > /dev/null 2>&1 || return 0
  for commit in $(git log --reverse --format=%H -- "$table"); do
    if git show "$commit:$table" 2> /dev/null | grep -q "^$id"$'\t'; then
      git show "$commit:$file" > "$out" 2> /dev/null || rm -f "$out"
      return 0
    fi
  done
}

test_command() {
  awk -v name="$1" '$1 == name {$1 = ""; print}' dv/tests.list
}

# Runs one test against an RTL copy; prints the exit status. The limit covers
# a harness build from scratch, which took over 900 s at the start of a CI run
# on a loaded machine.
run_test() {
  local name=$1 rtl=$2 build=$3 log=$4 command status
  command=$(test_command "$name")
  set +e
  RTL_DIR="$rtl" BUILD_DIR="$build" timeout "${MUTANT_TIMEOUT:-1800}" bash -c "$command" > "$log" 2>&1
  status=$?
  set -e
  echo "$status"
}

# Runs one test on the unchanged RTL and writes its status for the rows
baseline() {
  local out=$1 name=$2 status
  if [[ -z $(test_command "$name") ]]; then
    echo "missing from dv/tests.list" > "$out/base/$name.status"
    return
  fi
  status=$(run_test "$name" "$out/base/rtl" "$out/base/build_$name" "$out/base/$name.log")
  if [[ $status == 0 ]]; then
    echo pass
  elif [[ $status == 124 ]]; then
    echo "timed out on the unchanged RTL"
  else
    echo "fails on the unchanged RTL, see $out/base/$name.log"
  fi > "$out/base/$name.status"
}

# Judges one row: applies it to a copy, builds and runs its test, and writes
# the verdict and its message to the row's folder
# Copies rtl/ to DIR/rtl and applies one row there. Prints the line it took,
# or nothing when the line is gone.
apply_row() {
  local dir=$1 id=$2
  local file line old new at
  IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $file ]] || return 0
  rm -rf "$dir/rtl"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  drawn_copy "$id" "$file" "$dir/drawn.sv"
  at=$(locate "$dir/$file" "$line" "$old" "$([[ -f $dir/drawn.sv ]] && echo "$dir/drawn.sv")")
  [[ -z $at ]] && return 0
  python3 - "$dir/$file" "$at" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  echo "$at"
}

judge() {
  local out=$1 id=$2
  local unit kind file line old new test
  IFS=$'\t' read -r _ unit kind file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  verdict() {
    printf '%s\n%s\n' "$1" "$2" > "$dir/verdict"
  }
  local at
  at=$(apply_row "$dir" "$id")
  if [[ -z $at ]]; then
    verdict invalid "mutant $id: line gone ($file no longer holds the table's old text)"
    return
  fi
  local moved=""
  [[ $at != "$line" ]] && moved="mutant $id: $file:$line has moved to line $at. "
  local module
  module=$(basename "$file" .sv)
  if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module "$module" \
      -I"$dir/rtl" "$dir/rtl/cll_pkg.sv" "$dir/rtl/cll_gf_pkg.sv" "$dir/$file" -y "$dir/rtl" \
      > "$dir/lint.log" 2>&1; then
    verdict invalid "${moved}mutant $id: does not build"
    return
  fi
  local baseline
  baseline=$(cat "$out/base/$test.status" 2> /dev/null || echo "has no baseline")
  if [[ $baseline != pass ]]; then
    verdict survived "${moved}mutant $id ($unit, $file:$at): SURVIVED, not judged because $test $baseline"
    return
  fi
  local status
  status=$(run_test "$test" "$dir/rtl" "$dir/build" "$dir/test.log")
  if [[ $status -eq 124 ]]; then
    verdict survived "${moved}mutant $id ($unit, $file:$at): SURVIVED, wall-clock time-out is no kill"
  elif [[ $status -ne 0 ]]; then
    verdict killed "${moved}mutant $id ($unit, $file:$at): killed by $test"
  elif grep -q "^$id"$'\t' "$proved" 2> /dev/null; then
    verdict proved "${moved}mutant $id ($unit, $file:$at): survived, proved equivalent by formal/mutant_$id in make formal"
  elif grep -q "^$id"$'\t' "$waivers" 2> /dev/null; then
    verdict waived "${moved}mutant $id ($unit, $file:$at): survived, waived ($(grep "^$id"$'\t' "$waivers" | cut -f2-))"
  else
    verdict survived "${moved}mutant $id ($unit, $file:$at): SURVIVED $test"
  fi
}

run() {
  local out=$1
  shift
  local only=" $* "
  mkdir -p "$out"
  local killed=0 survived=0 invalid=0 waived=0 listed=0 equivalent=0

  [[ -f $survivors ]] || { echo "mutants: $survivors not found"; exit 1; }
  [[ -f $proved ]] || { echo "mutants: $proved not found"; exit 1; }
  # A row on the proved list needs its proof folder, which make formal runs
  local row
  for row in $(grep -v '^#' "$proved" | cut -f1); do
    ls formal/mutant_"$row"/*.sby > /dev/null 2>&1 || { echo "mutants: $row is listed as proved but formal/mutant_$row has no proof"; exit 1; }
  done
  if [[ $(grep -vc '^#' "$waivers" 2> /dev/null || true) -gt $max_waivers ]]; then
    echo "mutants: more than $max_waivers waivers in $waivers"
    exit 1
  fi

  # A kill counts only against a test that passes on the unchanged RTL. The
  # baselines run MUTANT_JOBS at a time, then the rows, each in its own copy
  # and build folder, reported in table order. A job that writes no status
  # or verdict makes its rows survivors, so the status of xargs is not needed.
  local tests name
  tests=$(awk -F'\t' -v only="$only" '$1 !~ /^#/ && $1 != "" && (only == "  " || index(only, " " $1 " ")) {print $8}' "$table" | sort -u)
  rm -rf "$out/base"
  mkdir -p "$out/base"
  cp -r rtl "$out/base/rtl"
  if [[ -n $tests ]]; then
    printf '%s\n' $tests | xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 'baseline "$0" "$1"' "$out" {} || true
  fi
  for name in $tests; do
    echo "baseline $name: $(cat "$out/base/$name.status" 2> /dev/null || echo "wrote no status")"
  done

  awk -F'\t' -v only="$only" '$1 !~ /^#/ && $1 != "" && (only == "  " || index(only, " " $1 " ")) {print $1}' "$table" |
    xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 'judge "$0" "$1"' "$out" {} || true

  local id verdict message
  while IFS=$'\t' read -r id _; do
    [[ $id == \#* || -z $id ]] && continue
    [[ $only != "  " && $only != *" $id "* ]] && continue
    if [[ ! -f $out/$id/verdict ]]; then
      echo "mutant $id: SURVIVED, no verdict written"
      survived=$((survived + 1))
      continue
    fi
    { read -r verdict; read -r message; } < "$out/$id/verdict"
    [[ -n $message ]] && echo "$message"
    # A known survivor is reported on every run but does not fail it
    case $verdict in
      killed)
        killed=$((killed + 1))
        grep -q "^$id"$'\t' "$survivors" && echo "mutant $id: killed but listed in $survivors, take it off"
        ;;
      waived) waived=$((waived + 1)) ;;
      proved) equivalent=$((equivalent + 1)) ;;
      invalid) invalid=$((invalid + 1)) ;;
      *)
        if grep -q "^$id"$'\t' "$survivors"; then
          echo "mutant $id: known survivor ($(grep "^$id"$'\t' "$survivors" | cut -f2-))"
          listed=$((listed + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
    esac
  done < "$table"
  echo "mutants: $killed killed, $survived survived, $listed known survivors, $equivalent proved equivalent, $waived waived, $invalid do not build or lost their line"
  [[ $survived -eq 0 ]]
}

export table waivers proved
export -f locate drawn_copy apply_row test_command run_test baseline judge

case $1 in
  draw) shift; draw "$@" ;;
  run) shift; run "${1:-build/mutants}" "${@:2}" ;;
  apply)
    # The mutated copy that an equivalence proof reads, in DIR/rtl
    [[ $# -eq 3 ]] || { echo "usage: mutants.sh apply DIR ID"; exit 2; }
    [[ -n $(apply_row "$2" "$3") ]] || { echo "mutants: $3 not applied, no such row or its line is gone"; exit 1; }
    ;;
  *) echo "usage: [MUTANT_KIND=data|control] mutants.sh draw UNIT COUNT SEED TEST FILES... | run [DIR] [ID...] | apply DIR ID"; exit 2 ;;
esac
