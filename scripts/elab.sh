#!/usr/bin/env bash
# Yosys reads the whole design and must find no latch, loop, undriven or multiply driven net.
set -u
out="${BUILD:-build}/elab"
mkdir -p "$out"
command -v yosys >/dev/null || { echo "ELAB FAIL yosys not found"; exit 1; }
files=$(grep -v '^\s*//' rtl/okn.f | grep -v '^\s*$' | tr '\n' ' ')
TMPDIR=/tmp yosys -q -l "$out/elab.log" -p "
  read_slang $files --top okn_top
  hierarchy -check -top okn_top
  proc
  opt_clean
  tee -o $out/check.txt check
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
" >/dev/null 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  echo "ELAB FAIL yosys exited $rc"
  tail -n 20 "$out/elab.log"
  exit 1
fi
status=0
if ! grep -q "Found and reported 0 problems" "$out/check.txt"; then
  echo "ELAB FAIL check section missing or problems reported"
  grep -iE "warning|problem|loop|driver|undriven" "$out/check.txt" | head -40
  status=1
fi
if [ ! -f "$out/latches.txt" ]; then
  echo "ELAB FAIL latch report missing"
  status=1
elif grep -q . "$out/latches.txt"; then
  echo "ELAB FAIL latches found"
  head -20 "$out/latches.txt"
  status=1
fi
[ $status -eq 0 ] && echo "ELAB PASS no latch, loop, undriven or multiply driven net"
exit $status
