#!/usr/bin/env bash
set -eu
top="${1:-}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${BUILD:-$root/build}"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"

# ONE UNIT OR THE RELEASE BLOCK
# Takes the routed netlist of a unit that was laid out, otherwise the
# synthesized one, and runs the reset check alone.
if [ -n "$top" ]; then
  netlist=""
  for candidate in \
    "$build/flow_unitpnr_$top/results/asap7/$top/base/6_final.v" \
    "$build/flow_unit_$top/results/asap7/$top/base/1_2_yosys.v" \
    "$build/flow_synth/results/asap7/$top/base/1_2_yosys.v"; do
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
  exit $?
fi

# OKN_TOP AT THE GATE SIZES
out="$build/gate/okn_top_small"
mkdir -p "$out"
passed=0
failed=0
if ! bash "$root/syn/run_flow.sh" gate >"$out/synth.log" 2>&1; then
  tail -n 20 "$out/synth.log"
  echo "TEST FAIL gate_synth: synthesis failed"
  echo "0 passed, 2 failed"
  exit 1
fi
netlist="$build/flow_gate/results/asap7/okn_top/base/1_2_yosys.v"
echo "netlist $netlist"

# Reset check
if python3 "$root/dv/gate/reset_check.py" "$netlist" okn_top "$out/reset"; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi

# Directed Read
models=$(ls "$root"/syn/models/*.sv)
if iverilog -g2012 -o "$out/gate_read.vvp" -s tb_gate_read "$root/rtl/common/okn_pkg.sv" \
  "$root/dv/gate/tb_gate_read.sv" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" $models \
  >"$out/gate_read_build.log" 2>&1; then
  vvp -n "$out/gate_read.vvp" >"$out/gate_read.log" 2>&1 || true
  grep -E '^(ERROR|data writes)' "$out/gate_read.log" | head -n 20 || true
  result=$(grep -E '^TEST (PASS|FAIL)' "$out/gate_read.log" | tail -n 1 || true)
  echo "${result:-TEST FAIL gate_read: simulation ended without a result}"
else
  grep -v -i warning "$out/gate_read_build.log" | head -n 20
  result="TEST FAIL gate_read: netlist did not compile"
  echo "$result"
fi
case "$result" in
  "TEST PASS"*) passed=$((passed + 1)) ;;
  *) failed=$((failed + 1)) ;;
esac

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
