#!/usr/bin/env bash
set -eu
stage="${1:-synth}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

# A unit with a row in pnr_params.txt is laid out at that row's sizes, and
# every other unit at its release defaults. The instances after "cut" are
# taken out of the unit and laid out as pieces of their own. "utilization N"
# places a unit's cells at N % instead of the config's value, for a unit
# whose global route was left congested at the config's value.
pnr_row() {
  awk -v unit="$1" '$1 == unit { $1 = ""; sub(/^ /, ""); print }' "$root/syn/asap7/pnr_params.txt" |
    sed 's/ *\butilization [0-9.]*//'
}
pnr_params() {
  pnr_row "$1" | sed 's/ *\bcut\b.*//'
}
pnr_cut() {
  pnr_row "$1" | sed -n 's/.*\bcut\b *//p'
}
pnr_utilization() {
  awk -v unit="$1" '$1 == unit { for (i = 2; i < NF; i++) if ($i == "utilization") print $(i + 1) }' \
    "$root/syn/asap7/pnr_params.txt"
}

top=okn_top
target=synth
PNR_UNITS="${PNR_UNITS:-okn_ctrl_fsm okn_bar_regs okn_axi_rd_mux okn_axi_wr_mux okn_fw_mailbox okn_stage_buf \
  okn_intr okn_prp okn_parse okn_sqe_fetch okn_cpl \
  okn_data_mover okn_dm_to_host okn_dm_to_dev okn_dm_land \
  okn_regulator okn_regulator_pipe okn_regulator_verdict okn_gcra okn_queue_arb}"
params=""
cut=""
abc_area="${ABC_AREA:-0}"
case "$stage" in
  synth)
    abc_area="${ABC_AREA:-1}"
    ;;
  pnr)
    # Past 40,000 cells the block is laid out unit by unit from the same
    # config and SDC, and a unit still past about 30,000 cells at its reduced
    # sizes in pieces. A run that stops is reported as missing by the figures
    # script, so the others still run.
    for unit in $PNR_UNITS; do
      "$0" unitpnr "$unit" || echo "unitpnr $unit stopped" >&2
    done
    python3 "$root/syn/flow_figures.py" "${BUILD:-$root/build}" $PNR_UNITS
    exit 0
    ;;
  gate)
    abc_area="${ABC_AREA:-1}"
    params=$(grep -v '^#' "$root/dv/gate/gate_params.txt")
    ;;
  unit)
    top="${2:?unit name missing}"
    if [ "${3:-release}" = pnr ]; then
      params=$(pnr_params "$top")
      cut=$(pnr_cut "$top")
    fi
    ;;
  unitpnr)
    top="${2:?unit name missing}"
    target=finish
    params=$(pnr_params "$top")
    cut=$(pnr_cut "$top")
    ;;
  arrays)
    [ "${2:-release}" = pnr ] && params=$(pnr_params okn_top)
    ;;
  *)
    echo "unknown stage $stage" >&2
    exit 2
    ;;
esac

build="${BUILD:-$root/build}/flow_${stage}"
case "$stage" in
  unit | unitpnr) build="${build}_${top}" ;;
esac
[ "$stage" = unit ] && [ -n "$params$cut" ] && build="${build}_pnr"
mkdir -p "$build"

# SOURCES OF THE RUN
commit=$(git -C "$root" rev-parse --short=7 HEAD 2>/dev/null || echo unknown)
[ -n "$(git -C "$root" status --porcelain -- rtl syn 2>/dev/null)" ] && commit="${commit}-modified"
echo "$commit" >"$build/commit.txt"
echo "${params:-release}" >"$build/sizes.txt"
echo "$cut" >"$build/cut.txt"

# CONFIG
files=$(grep -v '^\s*//' "$root/rtl/okn.f" | grep -v '^\s*$' | sed "s#^#$root/#" | tr '\n' ' ')

# The macro wrappers are left out, so every array shows at its own size.
if [ "$stage" = arrays ]; then
  out="$build/arrays_${2:-release}.txt"
  ARRAY_FILES="$files" ARRAY_TOP="$top" ARRAY_PARAMS="$params" ARRAY_INCLUDE="$root/rtl/common" \
    ARRAY_OUT="$out" TMPDIR=/tmp yosys -q -c "$root/syn/array_report.tcl" >"$build/arrays_${2:-release}.log" 2>&1
  python3 "$root/syn/array_summary.py" "$out"
  exit 0
fi

files="$files $root/syn/asap7/okn_ram_1p_asap7.sv $root/syn/asap7/okn_ram_1r1w_asap7.sv"
sed -e "s#@FILES@#$files#" -e "s#@ROOT@#$root#g" -e "s#@TOP@#$top#g" -e "s#@PARAMS@#$params#" \
  -e "s#@ABC_AREA@#$abc_area#" -e "s#@CUT@#$cut#" \
  "$root/syn/asap7/config.mk.in" >"$build/config.mk"

# FLOW
cd "$build"
export TMPDIR=/tmp
flow_make() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$build/config.mk" WORK_HOME="$build" \
    NUM_CORES="${NUM_CORES:-3}" "$@"
}
flow_make synth

# DIE SIZE
# The core is sized for the cells at the config's utilization, and grown
# where the pins need more edge. A pin takes every second track of M4 or M5
# (96 nm), and a fifth of the edge is left for the corners and the power
# straps.
if [ "$target" = finish ]; then
  netlist="$build/results/asap7/$top/base/1_2_yosys.v"
  area=$(sed -n 's/^ *Chip area for .*: *//p' "$build/reports/asap7/$top/base/synth_stat.txt" | tail -1)
  utilization=$(pnr_utilization "$top")
  [ -n "$utilization" ] || utilization=$(sed -n 's/^export CORE_UTILIZATION = //p' "$build/config.mk")
  pins=$(awk -v top="$top" '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = (name == top); next }
    inside && ($1 == "input" || $1 == "output" || $1 == "inout") {
      width = 1
      if (match($0, /\[[0-9]+:[0-9]+\]/)) {
        split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
        width = (range[1] > range[2] ? range[1] - range[2] : range[2] - range[1]) + 1
      }
      count += width
    }
    END { print count + 0 }' "$netlist")
  [ -n "$area" ] && [ "$pins" -gt 0 ] || { echo "no cell area or pins for $top" >&2; exit 1; }
  utilization=$(awk -v area="$area" -v pins="$pins" -v cells="$utilization" 'BEGIN {
    side = sqrt(area * 100 / cells)
    pin_side = pins * 0.096 / 0.8 / 4 - 2
    if (pin_side > side) side = pin_side
    printf "%.1f", area * 100 / (side * side)
  }')
  echo "die: $pins pins, $area um2 of cells, utilization $utilization %" | tee "$build/die_size.txt"
  flow_make "$target" CORE_UTILIZATION="$utilization"
fi

results="$build/results/asap7/$top/base"
reports="$build/reports/asap7/$top/base"

# ROUTED TIMING AND DRC
if [ "$target" = finish ]; then
  export STA_ODB="$results/6_final.odb"
  export STA_SPEF="$results/6_final.spef"
  export STA_SDC="$results/6_final.sdc"
  export STA_OUT="$reports/signoff"
  export STA_DRC="$reports/5_route_drc.rpt"
  export STA_LOG="$build/logs/asap7/$top/base"
  flow_make --no-print-directory run \
    RUN_SCRIPT="$root/syn/asap7/signoff_report.tcl" >"$reports/signoff.log" 2>&1
  cat "$STA_OUT.summary.txt"
  exit 0
fi

# PRE-PLACEMENT TIMING
STA_LIBS="$(flow_make --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
export STA_LIBS
export STA_NETLIST="$results/1_2_yosys.v"
export STA_TOP="$top"
export STA_SDC="$root/syn/asap7/constraint.sdc"
export STA_OUT="$reports/sta_wc"
export OKN_PNR_CUT="$cut"
[ "$stage" = synth ] && export STA_BY_INSTANCE=1
sta -no_init -no_splash -exit "$root/syn/asap7/sta_report.tcl" >"$reports/sta_wc.log" 2>&1
cat "$STA_OUT.summary.txt"
grep -m1 'Chip area' "$reports/synth_stat.txt" || true
