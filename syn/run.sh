#!/usr/bin/env bash
# Synthesis (synth) and layout (pnr) on ASAP7 with the OpenROAD flow in $FLOW_HOME
set -euo pipefail

mode=${1:-}
out=${2:-}
shift 2 || true
root=$(cd "$(dirname "$0")/.." && pwd)

# Units taken through layout one at a time, each from the same config and SDC
UNITS=(cll_tx_packer cll_credit_mgr cll_tx_seq cll_tx_ctrl_fill cll_crc64_gen
  cll_fec_enc cll_lane_adapter_tx cll_lane_adapter_rx cll_rx_aligner
  cll_lane_destripe cll_rx_decode cll_rx_reorder cll_rx_unpacker cll_ltssm
  cll_regs cll_link_sync)

# A unit past 40,000 cells at the default build is laid out at a reduced build
# (UNIT_DEFINES) or as its submodules, each laid out as a top of its own at the
# default build (UNIT_SPLIT) with the parameters its parent gives it
# (UNIT_PARAMS). syn/README.md gives the cell counts behind each choice.
# CLL_DEFINES, CLL_TOP_PARAMS or CLL_WRITE_CLOCK set in the environment
# replaces its table.
declare -A UNIT_DEFINES=(
  [cll_lane_adapter_rx]="-D CLL_MAX_LANES=2"
  [cll_rx_unpacker]="-D CLL_NUM_VC=2"
)
declare -A UNIT_SPLIT=(
  [cll_tx_packer]="cll_tx_pack_lane cll_tx_pack_grant"
  [cll_rx_decode]="cll_fec_dec cll_crc64_chk cll_rx_decode_core"
  [cll_lane_adapter_tx]="cll_async_fifo cll_lane_tx_core cll_lane_tx_phy"
)
declare -A UNIT_PARAMS=(
  [cll_fec_dec]="TAG_W 67"
  [cll_rx_decode_core]="TAG_W 67"
  [cll_async_fifo]="WIDTH 257 DEPTH 16"
  [cll_lane_tx_core]="FIFO_DEPTH 16 FILL_THRESHOLD 6"
  # the depth32 build's reorder depth, because MAX_LANES 2 leaves 41,203 cells
  [cll_rx_reorder]="REORDER_DEPTH 32"
)

# The lane FIFO has no clk_i or lane_clk_i, so the SDC takes its write clock
# as the core clock or the lane clock from CLL_WRITE_CLOCK. The transmit
# adapter writes its FIFOs on the core clock.
declare -A UNIT_WRITE_CLOCK=(
  [cll_async_fifo]=core
)

# Placement per unit where the config's 40% core utilization, 0.55 placement
# density and 2 um macro halo did not route. Each entry gives the trouble the
# earlier run had. A lower cap only matters where the port rule below leaves
# the utilization above it.
declare -A UNIT_UTILIZATION=(
  # XOR matrices fill every track around them (5,138 router violations after
  # the first pass of the generator at 40%)
  [cll_crc64_gen]=25
  [cll_crc64_chk]=25
  [cll_fec_dec]=25
  # 141 of the 227 overflowing regions were vertical, at the macros' pin edges
  [cll_rx_reorder]=20
  [cll_rx_unpacker]=20
  # 986 router violations at 40% of the first pass, with the macros at 2 um
  [cll_tx_seq]=30
)
declare -A UNIT_DENSITY=(
  [cll_crc64_gen]=0.40
  [cll_crc64_chk]=0.40
  [cll_fec_dec]=0.40
  [cll_rx_reorder]=0.45
  [cll_rx_unpacker]=0.45
  [cll_tx_seq]=0.45
)
# The reorder engine's macros (fakeregfile_64x64 at REORDER_DEPTH 32,
# fakeregfile_128x64 at the default depth) and the unpacker's carry all their
# 208 or 210 pins on one long edge, on every second or third M4 track. At 6 um
# the channel in front of a pin edge is 12 um wide and holds about 580
# vertical tracks on M3, M5 and M7 after the platform's 25% derating, against
# about 190 at 2 um. The sequencer's four replay macros get
# 4 um to leave the router more room at their pins. The aligner's deskew macros
# get 4 um because at 2 um the gaps between them held no placement row (the
# platform removes rows within 2 um of a macro). Their clock leaves then sat
# outside the macro blocks and reached some clock pins over long wires, and
# after global routing lane 2's write data had -71.3 ps of hold that the
# repair could not fix.
declare -A UNIT_HALO=(
  [cll_rx_reorder]="6 6"
  [cll_rx_unpacker]="6 6"
  [cll_tx_seq]="4 4"
  [cll_rx_aligner]="4 4"
)

# The aligner's 4 um halos leave row segments about 4 um wide between its
# deskew macros, which the platform's M5 straps at a 5.4 um pitch can miss, and
# the final report then finds those rows' cells unconnected to VSS. Its power
# grid is the platform's with the M5 strap pitch given here. run.sh writes that
# grid into the unit's build folder.
declare -A UNIT_M5_PITCH=(
  [cll_rx_aligner]=2.7
)

# The sequencer's hold at the replay macros' inputs lost about 40 ps between
# the repair after global routing and sign-off, where nothing repairs hold, so
# its repairs aim this many ps above zero.
declare -A UNIT_HOLD_MARGIN=(
  [cll_tx_seq]=50
)

fail() {
  echo "$mode: FAILED: $*"
  exit 1
}

[[ $mode == synth || $mode == pnr ]] && [[ -n $out ]] || {
  echo "usage: run.sh synth|pnr <build folder> [design ...]"
  exit 2
}
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
for tool in yosys openroad; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

# One flow run for a design, logged under the build folder
flow() {
  local design=$1
  shift
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/$design" \
    DESIGN_NAME="$design" "$@"
}

# Pulls one value out of a log line of the form "<label> <value>"
value_after() {
  local label=$1 file=$2
  [[ -f $file ]] || return 1
  grep -m1 -F "$label" "$file" | awk '{print $NF}'
}

negative() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}

if [[ $mode == synth ]]; then
  designs=("$@")
  [[ ${#designs[@]} -gt 0 ]] || designs=(cll_link)
  failed=0
  for design in "${designs[@]}"; do
    log=$out/$design/synth.log
    mkdir -p "$out/$design"
    echo "synth: $design, log in $log"
    if ! flow "$design" synth > "$log" 2>&1; then
      echo "synth: $design FAILED in synthesis (see $log)"
      failed=1
      continue
    fi
    if ! CLL_PRE_PLACEMENT=1 flow "$design" run RUN_SCRIPT="$root/syn/timing.tcl" \
      RUN_LOG_NAME_STEM=timing >> "$log" 2>&1; then
      echo "synth: $design FAILED in the timing report (see $log)"
      failed=1
      continue
    fi

    unconstrained=0
    for label in "cll: inputs without delay" "cll: outputs without delay" \
      "cll: unconstrained endpoints" "cll: unknown warnings"; do
      value=$(value_after "$label" "$log") || true
      if [[ $value != 0 ]]; then
        echo "synth: $design FAILED: ${label#cll: } ${value:-not reported} (see $log)"
        unconstrained=1
      fi
    done
    ((unconstrained == 0)) || {
      failed=1
      continue
    }

    cells=$(value_after "cll: cells" "$log") || true
    macros=$(value_after "cll: macros" "$log") || true
    slack=$(value_after "cll: worst setup slack WC" "$log") || true
    if [[ -z $cells || -z $macros || -z $slack ]]; then
      echo "synth: $design FAILED: cell count or worst slack missing from $log"
      failed=1
      continue
    fi
    echo "synth: $design $cells cells, $macros macros, worst setup slack at WC $slack ps"
    if negative "$slack"; then
      echo "synth: $design FAILED: negative setup slack"
      failed=1
    fi
  done
  exit $failed
fi

# Layout: every unit routed, no DRC violation, no negative setup or hold slack
[[ -n ${CLL_DEFINES+set} ]] && CLL_DEFINES_GIVEN=$CLL_DEFINES
[[ -n ${CLL_TOP_PARAMS+set} ]] && CLL_TOP_PARAMS_GIVEN=$CLL_TOP_PARAMS
[[ -n ${CLL_WRITE_CLOCK+set} ]] && CLL_WRITE_CLOCK_GIVEN=$CLL_WRITE_CLOCK
given=("$@")
[[ ${#given[@]} -gt 0 ]] || given=("${UNITS[@]}")
units=()
for unit in "${given[@]}"; do
  if [[ -n ${UNIT_SPLIT[$unit]:-} ]]; then
    echo "pnr: $unit split into ${UNIT_SPLIT[$unit]}"
    read -r -a parts <<< "${UNIT_SPLIT[$unit]}"
    units+=("${parts[@]}")
  else
    units+=("$unit")
  fi
done
failed=0
for unit in "${units[@]}"; do
  log=$out/$unit/flow.log
  mkdir -p "$out/$unit"
  start=$SECONDS
  export CLL_DEFINES=${CLL_DEFINES_GIVEN-${UNIT_DEFINES[$unit]:-}}
  export CLL_TOP_PARAMS=${CLL_TOP_PARAMS_GIVEN-${UNIT_PARAMS[$unit]:-}}
  export CLL_WRITE_CLOCK=${CLL_WRITE_CLOCK_GIVEN-${UNIT_WRITE_CLOCK[$unit]:-}}
  echo "pnr: $unit, build \"${CLL_DEFINES:-default}\"${CLL_TOP_PARAMS:+, parameters \"$CLL_TOP_PARAMS\"}${CLL_WRITE_CLOCK:+, write clock $CLL_WRITE_CLOCK}, log in $log"

  # Past 40,000 cells a unit needs a reduced build or a split
  if ! flow "$unit" synth > "$log" 2>&1; then
    echo "pnr: $unit FAILED in synthesis (see $log)"
    failed=1
    continue
  fi
  stat=$out/$unit/reports/asap7/$unit/base/synth_stat.txt
  cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.E+-]+ +cells$' "$stat" 2> /dev/null | awk '{print $1}') || true
  if [[ -z $cells ]]; then
    echo "pnr: $unit FAILED: no cell count in $stat"
    failed=1
    continue
  fi
  if ((cells > 40000)); then
    echo "pnr: $unit FAILED: $cells cells, past 40,000, needs a reduced build or a split"
    failed=1
    continue
  fi

  # Most units have far more port bits than their cells would give die edge
  # at 40% utilization. The pin placer finds about one position per 0.099 um
  # of edge on ASAP7, so we lower the utilization until the edge holds every
  # port bit with 15% to spare.
  ports=$(grep -m1 -E '^ +[0-9]+ +- port bits$' "$stat" | awk '{print $1}') || true
  area=$(grep -m1 -E '^ +[0-9]+ +[0-9.E+-]+ +cells$' "$stat" | awk '{print $2}') || true
  if [[ -z $ports || -z $area ]]; then
    echo "pnr: $unit FAILED: no port or area figure in $stat"
    failed=1
    continue
  fi
  cap=${UNIT_UTILIZATION[$unit]:-40}
  density=${UNIT_DENSITY[$unit]:-0.55}
  halo=${UNIT_HALO[$unit]:-2 2}
  utilization=$(awk -v ports="$ports" -v area="$area" -v cap="$cap" 'BEGIN {
    side = ports * 0.099 / 4 * 1.15 - 2
    u = side > 0 ? 100 * area / (side * side) : cap
    if (u > cap) u = cap
    if (u < 1) u = 1
    printf "%.1f", u }')
  echo "pnr: $unit $cells cells, $ports port bits, core utilization $utilization%," \
    "placement density $density, macro halo $halo um"

  settings=()
  if [[ -n ${UNIT_HOLD_MARGIN[$unit]:-} ]]; then
    settings+=("HOLD_SLACK_MARGIN=${UNIT_HOLD_MARGIN[$unit]}")
  fi
  if [[ -n ${UNIT_M5_PITCH[$unit]:-} ]]; then
    grid=$FLOW_HOME/platforms/asap7/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
    sed -E "/-layer \{M5\}/s/-pitch \{[0-9.]+\}/-pitch {${UNIT_M5_PITCH[$unit]}}/" "$grid" \
      > "$out/$unit/pdn.tcl" 2> /dev/null || true
    if ! grep -q -F -- "-layer {M5} -width {0.12} -spacing {0.072} -pitch {${UNIT_M5_PITCH[$unit]}}" \
      "$out/$unit/pdn.tcl" 2> /dev/null; then
      echo "pnr: $unit FAILED: no M5 strap line to change in $grid"
      failed=1
      continue
    fi
    settings+=("PDN_TCL=$out/$unit/pdn.tcl")
  fi
  [[ ${#settings[@]} -eq 0 ]] || echo "pnr: $unit flow settings ${settings[*]}"
  if ! flow "$unit" finish CORE_UTILIZATION="$utilization" PLACE_DENSITY="$density" \
    MACRO_PLACE_HALO="$halo" "${settings[@]}" >> "$log" 2>&1; then
    echo "pnr: $unit FAILED in the flow (see $log)"
    failed=1
    continue
  fi
  flow "$unit" run RUN_SCRIPT="$root/syn/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
    > "$out/$unit/signoff.log" 2>&1 || {
    echo "pnr: $unit FAILED in the sign-off report (see $out/$unit/signoff.log)"
    failed=1
    continue
  }

  report=$out/$unit/signoff.log
  unit_failed=0
  for label in "cll: drc violations" "cll: unrouted nets" "cll: setup slack WC" \
    "cll: hold slack WC" "cll: setup slack BC" "cll: hold slack BC" \
    "cll: inputs without delay" "cll: outputs without delay" \
    "cll: unconstrained endpoints" "cll: unknown warnings"; do
    value=$(value_after "$label" "$report") || true
    if [[ -z $value || $value == none ]]; then
      echo "pnr: $unit FAILED: no \"$label\" line in $report"
      unit_failed=1
    elif [[ $label == *slack* ]]; then
      negative "$value" && {
        echo "pnr: $unit FAILED: ${label#cll: } $value ps"
        unit_failed=1
      }
    elif [[ $value != 0 ]]; then
      echo "pnr: $unit FAILED: ${label#cll: } $value"
      unit_failed=1
    fi
  done
  peak=$(grep -h -o 'Peak memory: [0-9]*KB' "$out/$unit/logs/asap7/$unit/base/"*.log |
    awk '{ kb = $3 + 0; if (kb > most) most = kb } END { printf "%.1f", most / 1048576 }') || true
  echo "pnr: $unit run time $(((SECONDS - start) / 60)) min, peak memory $peak GB"
  [[ $unit_failed == 0 ]] && echo "pnr: $unit passed"
  failed=$((failed | unit_failed))
done
exit $failed
