#!/usr/bin/env bash
# Runs the OpenROAD flow on ASAP7.
#   run_flow.sh synth        okn_top at release sizes, synthesis and pre-placement timing
#   run_flow.sh pnr          okn_top at the reduced sizes of asap7/pnr_params.txt, to GDS
#   run_flow.sh unit NAME    one unit at release sizes, synthesis and pre-placement timing
set -eu
stage="${1:-synth}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

top=okn_top
target=synth
params=""
case "$stage" in
  synth) ;;
  pnr)
    target=finish
    params=$(cat "$root/syn/asap7/pnr_params.txt")
    ;;
  unit)
    top="${2:?unit name missing}"
    ;;
  *)
    echo "unknown stage $stage" >&2
    exit 2
    ;;
esac

build="${BUILD:-$root/build}/flow_${stage}"
[ "$stage" = unit ] && build="${build}_${top}"
mkdir -p "$build"

# CONFIG
files=$(grep -v '^\s*//' "$root/rtl/okn.f" | grep -v '^\s*$' | sed "s#^#$root/#" | tr '\n' ' ')
files="$files $root/syn/asap7/okn_ram_1p_asap7.sv $root/syn/asap7/okn_ram_1r1w_asap7.sv"
sed -e "s#@FILES@#$files#" -e "s#@ROOT@#$root#g" -e "s#@TOP@#$top#g" -e "s#@PARAMS@#$params#" \
  "$root/syn/asap7/config.mk.in" >"$build/config.mk"

# FLOW
cd "$build"
export TMPDIR=/tmp
flow_make() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$build/config.mk" WORK_HOME="$build" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" "$@"
}
flow_make "$target"
[ "$target" = finish ] && exit 0

# PRE-PLACEMENT TIMING
results="$build/results/asap7/$top/base"
reports="$build/reports/asap7/$top/base"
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
