#!/usr/bin/env bash
# Runs the OpenROAD flow on ASAP7.
#   run_flow.sh synth          okn_top at release sizes, synthesis and pre-placement timing
#   run_flow.sh pnr            okn_top at the reduced sizes of asap7/pnr_params.txt, to GDS
#   run_flow.sh unit NAME      one unit at release sizes, synthesis and pre-placement timing
#   run_flow.sh unitpnr NAME   one unit at release sizes, to GDS, then timing at both corners
#   run_flow.sh arrays [pnr]   RAM arrays and flop bits of okn_top, at release or pnr sizes
set -eu
stage="${1:-synth}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

top=okn_top
target=synth
params=""
abc_area="${ABC_AREA:-0}"
case "$stage" in
  synth)
    abc_area="${ABC_AREA:-1}"
    ;;
  pnr)
    target=finish
    params=$(grep -v '^#' "$root/syn/asap7/pnr_params.txt")
    ;;
  unit)
    top="${2:?unit name missing}"
    ;;
  unitpnr)
    top="${2:?unit name missing}"
    target=finish
    ;;
  arrays)
    [ "${2:-release}" = pnr ] && params=$(grep -v '^#' "$root/syn/asap7/pnr_params.txt")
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
mkdir -p "$build"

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
  -e "s#@ABC_AREA@#$abc_area#" \
  "$root/syn/asap7/config.mk.in" >"$build/config.mk"

# FLOW
cd "$build"
export TMPDIR=/tmp
flow_make() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$build/config.mk" WORK_HOME="$build" \
    NUM_CORES="${NUM_CORES:-3}" "$@"
}
flow_make "$target"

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
[ "$stage" = synth ] && export STA_BY_INSTANCE=1
sta -no_init -no_splash -exit "$root/syn/asap7/sta_report.tcl" >"$reports/sta_wc.log" 2>&1
cat "$STA_OUT.summary.txt"
grep -m1 'Chip area' "$reports/synth_stat.txt" || true
