#!/usr/bin/env bash
# Gate-level reset check of one netlist from the flow builds.
#   run_gate.sh NAME    okn_top or a unit; takes the routed netlist if the unit
#                       was laid out, otherwise the synthesized one
set -eu
top="${1:?design name missing}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${BUILD:-$root/build}"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

netlist=""
for candidate in \
  "$build/flow_unitpnr_$top/results/asap7/$top/base/6_final.v" \
  "$build/flow_unit_$top/results/asap7/$top/base/1_2_yosys.v" \
  "$build/flow_synth/results/asap7/$top/base/1_2_yosys.v" \
  "$build/flow_pnr/results/asap7/$top/base/6_final.v"; do
  if [ -f "$candidate" ]; then
    netlist="$candidate"
    break
  fi
done
if [ -z "$netlist" ]; then
  echo "TEST FAIL gate_reset_$top: no netlist in $build"
  exit 1
fi
echo "netlist $netlist"
python3 "$root/dv/gate/reset_check.py" "$netlist" "$top" "$build/gate/$top"
