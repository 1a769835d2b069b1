#!/usr/bin/env bash
# Runs every SymbiYosys proof under formal/ and the Verilator runs of the same properties
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=${1:-build/formal}
[[ $out = /* ]] || out="$root/$out"
mkdir -p "$out"
# Under the load of make ci, with tests and mutants beside the proofs, the
# reorder engine's order and NAK proofs took 430 s and 370 s and
# credit_mgr.fresh_field came close to 420 s, so each proof gets 900 s
limit=${FORMAL_TIMEOUT:-900}

for tool in sby yosys verilator; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done

mapfile -t known < <(grep -v '^#' formal/known_failures.list | awk 'NF {print $1}')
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

# Proofs: one line each with mode, depth, result and time, two at a time. Only a
# FAIL with a counterexample can be a listed known issue; ERROR, UNKNOWN and
# time-outs always fail.
jobs=${FORMAL_JOBS:-2}
proofs=()

# A proof in formal/mutant_ID compares a unit with the mutated copy of that
# row of the mutant table, made by scripts/mutants.sh and renamed MODULE_ID.
# It runs from a tree in the build folder that holds the copy beside the proof.
stage_mutant() {
  local dir=$1 id file module tree
  id=${dir#formal/mutant_}
  file=$(awk -F'\t' -v id="$id" '$1 == id {print $4}' dv/mutants/mutants.tsv)
  [[ -n $file ]] || { echo "formal: $dir names no row of the mutant table" >&2; return 1; }
  module=$(basename "$file" .sv)
  tree="$out/tree"
  mkdir -p "$tree/formal"
  ln -sfn "$root/rtl" "$tree/rtl"
  ln -sfn "$root/formal/common" "$tree/formal/common"
  rm -rf "$tree/$dir" "$out/copy_$id"
  cp -r "$dir" "$tree/$dir"
  bash scripts/mutants.sh apply "$out/copy_$id" "$id" >&2 || return 1
  sed "s/^module $module\$/module ${module}_$id/" "$out/copy_$id/$file" > "$tree/$dir/${module}_$id.sv"
  echo "$tree/$dir"
}

# FORMAL_ONLY="DIR..." runs the proofs of those folders under formal/ alone
only=" ${FORMAL_ONLY:-} "
for sby_file in formal/*/*.sby; do
  dir=$(dirname "$sby_file")
  [[ $only != "  " && $only != *" $(basename "$dir") "* ]] && continue
  if [[ $dir == formal/mutant_* ]]; then
    dir=$(stage_mutant "$dir") || { echo "formal: no mutated copy for $sby_file"; failed=$((failed + 1)); continue; }
  fi
  base=$(basename "$sby_file" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$base.sby")
  for task in ${tasks:--}; do
    proofs+=("$dir $base $task")
  done
done

run_proof() {
  local dir=$1 base=$2 task=$3 name task_arg start rc result seconds config mode depth engine how
  if [[ $task == "-" ]]; then
    name=$base
    task_arg=()
  else
    name=$base.$task
    task_arg=("$task")
  fi
  config=$(cd "$dir" && sby --dumpcfg "$base.sby" "${task_arg[@]}")
  mode=$(awk '/^mode /{print $2}' <<< "$config")
  depth=$(awk '/^depth /{print $2}' <<< "$config")
  engine=$(awk 'found && NF {print; exit} /^\[engines\]/ {found = 1}' <<< "$config")
  case $mode in
    prove) [[ $engine == *pdr* ]] && how="prove, PDR, unbounded" || how="prove, k-induction length $depth" ;;
    bmc) how="bmc, depth $depth" ;;
    *) how="mode $mode, depth $depth" ;;
  esac
  start=$(date +%s)
  (cd "$dir" && timeout "$limit" sby -f -d "$out/$name" "$base.sby" "${task_arg[@]}") > "$out/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [[ $rc -eq 124 ]]; then
    result=TIMEOUT
  elif [[ -f $out/$name/status ]]; then
    result=$(awk '{print $1; exit}' "$out/$name/status")
  else
    result=ERROR
  fi
  echo "$name|$how|$result|$seconds" > "$out/$name.result"
}

# The longest proofs start first, from the times of the last full run, so that
# none of them starts last
longest="credit_mgr.fresh_field tx_seq rx_reorder.order rx_reorder.nak rx_reorder.unit"
starts=()
for first in $longest ""; do
  for entry in "${proofs[@]}"; do
    read -r dir base task <<< "$entry"
    name=$base
    [[ $task != "-" ]] && name=$base.$task
    if [[ $name == "$first" || (-z $first && " $longest " != *" $name "*) ]]; then
      starts+=("$entry")
    fi
  done
done

for entry in "${starts[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_proof $entry &
done
wait

for entry in "${proofs[@]}"; do
  read -r dir base task <<< "$entry"
  name=$base
  [[ $task != "-" ]] && name=$base.$task
  if [[ -f $out/$name.result ]]; then
    IFS='|' read -r name how result seconds < "$out/$name.result"
  else
    how="unknown mode"
    result=ERROR
    seconds=0
  fi
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    echo "proof $name ($how): PASS (${seconds} s)"
  elif [[ $result == FAIL ]] && is_known "$name"; then
    known_failed=$((known_failed + 1))
    echo "proof $name ($how): FAIL, known issue (${seconds} s), log $out/$name.log"
  else
    failed=$((failed + 1))
    echo "proof $name ($how): $result (${seconds} s), log $out/$name.log"
    grep -E 'failed assertion|ERROR' "$out/$name.log" | head -5 | sed 's/^/    /'
  fi
done

# The same properties as concurrent SVA in Verilator
while read -r name command; do
  [[ -z $name || $name == \#* ]] && continue
  [[ $only != "  " && $only != *" $name "* ]] && continue
  log="$out/sva_$name.log"
  start=$(date +%s)
  if BUILD_DIR="$out/sva" bash -c "$command" > "$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  seconds=$(($(date +%s) - start))
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    echo "sva $name: pass (${seconds} s) $summary"
  elif is_known "sva_$name"; then
    known_failed=$((known_failed + 1))
    echo "sva $name: FAIL, known issue (${seconds} s) $summary, log $log"
  else
    failed=$((failed + 1))
    echo "sva $name: FAIL (${seconds} s) $summary, log $log"
    grep -E 'FAIL|Error' "$log" | head -5 | sed 's/^/    /'
  fi
done < dv/formal_sva/runs.list

echo "known failures, listed in formal/known_failures.list and not counted below: $known_failed"
echo "$passed passed, $failed failed"
# A run that proves nothing, for example a FORMAL_ONLY that names no folder, fails
if [[ $((passed + failed + known_failed)) -eq 0 ]]; then
  echo "no proof ran"
  exit 1
fi
[[ $failed -eq 0 ]]
