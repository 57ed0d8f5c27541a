#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build.
set -u
out="${BUILD:-build}/lint"
mkdir -p "$out"
pass=0
fail=0

check() {
  local name="$1"
  shift
  if "$@" >"$out/$name.log" 2>&1; then
    echo "LINT PASS $name"
    pass=$((pass + 1))
  else
    echo "LINT FAIL $name (see $out/$name.log)"
    tail -n 20 "$out/$name.log"
    fail=$((fail + 1))
  fi
}

for tool in verilator slang; do
  command -v "$tool" >/dev/null || { echo "LINT FAIL $tool not found"; exit 1; }
done

check verilator_rtl verilator --lint-only -Wall rtl/lint/okn_waivers.vlt -f rtl/okn.f --top-module okn_top
check verilator_rtl_chk verilator --lint-only -Wall rtl/lint/okn_waivers.vlt -f rtl/okn.f -f rtl/okn_chk.f --top-module okn_top
check slang_rtl slang -q -f rtl/okn.f --top okn_top
check slang_rtl_chk slang -q -f rtl/okn.f -f rtl/okn_chk.f --top okn_top

echo "lint: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
