#!/usr/bin/env bash
# Runs every SymbiYosys task under dv/formal. Run from the repository root.
set -u
export TMPDIR=/tmp
root="$(cd "$(dirname "$0")" && pwd)"
out="${BUILD:-build}/formal"
mkdir -p "$out"
pass=0
fail=0

command -v sby >/dev/null || { echo "FORMAL FAIL sby not found"; echo "0 passed, 1 failed"; exit 1; }

for sby_file in "$root"/*/*.sby; do
  proof="$(basename "$sby_file" .sby)"
  tasks="$(sby --dumptasks "$sby_file" 2>/dev/null)"
  [ -n "$tasks" ] || tasks="-"

  for task in $tasks; do
    name="$proof"
    args=()
    if [ "$task" != "-" ]; then
      name="${proof}_${task}"
      args=("$task")
    fi

    cfg="$(sby --dumpcfg "$sby_file" "${args[@]}" 2>/dev/null)"
    mode="$(awk '$1 == "mode" { print $2 }' <<<"$cfg" | tail -n 1)"
    depth="$(awk '$1 == "depth" { print $2 }' <<<"$cfg" | tail -n 1)"

    # sby resolves [files] against the folder of the .sby file
    (cd "$(dirname "$sby_file")" &&
      sby -f -d "$out/$name" "$(basename "$sby_file")" "${args[@]}" >"$out/$name.log" 2>&1)
    status="$(awk 'NR == 1 { print $1 }' "$out/$name/status" 2>/dev/null)"

    if [ "$status" = "PASS" ] && [ "$mode" = "prove" ]; then
      echo "FORMAL PASS $name (proof)"
      pass=$((pass + 1))
    elif [ "$status" = "PASS" ] && [ "$mode" = "bmc" ]; then
      echo "FORMAL PASS $name (bmc depth ${depth:-20})"
      pass=$((pass + 1))
    elif [ "$status" = "PASS" ] && [ "$mode" = "cover" ]; then
      echo "FORMAL PASS $name (cover depth ${depth:-20})"
      pass=$((pass + 1))
    else
      echo "FORMAL FAIL $name (${status:-ERROR}, see $out/$name.log)"
      fail=$((fail + 1))
    fi
  done
done

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
