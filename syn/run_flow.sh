#!/usr/bin/env bash
# Runs the OpenROAD flow on okn_top: "synth" at release sizes, "pnr" at the reduced sizes of syn/asap7/pnr_params.mk.
set -eu
stage="${1:-synth}"
root="$(cd "$(dirname "$0")/.." && pwd)"
build="${BUILD:-$root/build}/flow_$stage"
mkdir -p "$build"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
files=$(grep -v '^\s*//' "$root/rtl/okn.f" | grep -v '^\s*$' | sed "s#^#$root/#" | tr '\n' ' ')
files="$files $root/syn/asap7/okn_ram_1p_asap7.sv $root/syn/asap7/okn_ram_1r1w_asap7.sv"
params=""
[ "$stage" = "pnr" ] && params=$(cat "$root/syn/asap7/pnr_params.txt")
sed -e "s#@FILES@#$files#" -e "s#@ROOT@#$root#g" -e "s#@PARAMS@#$params#" \
  "$root/syn/asap7/config.mk.in" >"$build/config.mk"
cd "$build"
target=synth
[ "$stage" = "pnr" ] && target=finish
TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$build/config.mk" \
  WORK_HOME="$build" NUM_CORES="$(nproc)" "$target"
