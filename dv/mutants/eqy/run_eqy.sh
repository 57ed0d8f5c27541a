#!/usr/bin/env bash
# Equivalence proofs of surviving mutants: dv/mutants/eqy/run_eqy.sh [ID ...]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}
table=$root/dv/mutants/mutants.tsv
export TMPDIR=/tmp

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  for config in "$root"/dv/mutants/eqy/*.eqy; do
    ids+=("$(basename "$config" .eqy)")
  done
fi

failed=0
for id in "${ids[@]}"; do
  work=$build/eqy/$id
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r "$root/rtl" "$work/gold/"
  cp -r "$root/rtl" "$work/gate/"

  # Apply the table row to the gate copy, and refuse a row whose line has moved.
  if ! python3 - "$table" "$id" "$work/gate" <<'PY'
import sys
table, wanted, tree = sys.argv[1:]
for raw in open(table):
    if raw.startswith("#") or not raw.strip():
        continue
    fields = raw.rstrip("\n").split("\t")
    if fields[0] != wanted:
        continue
    path, number, old, new = fields[2], int(fields[3]), fields[5], fields[6]
    lines = open(f"{tree}/{path}").readlines()
    if number > len(lines) or lines[number - 1].strip() != old:
        sys.exit(f"{wanted}: line {number} of {path} no longer matches the table")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    open(f"{tree}/{path}", "w").writelines(lines)
    sys.exit(0)
sys.exit(f"{wanted}: not in the table")
PY
  then
    echo "EQY FAIL $id: mutant not applied"
    failed=1
    continue
  fi

  (cd "$work" && eqy -f -j "${EQY_JOBS:-$(nproc)}" -d run "$root/dv/mutants/eqy/$id.eqy" >eqy.log 2>&1)
  if [ -f "$work/run/PASS" ]; then
    echo "EQY PASS $id"
  else
    echo "EQY FAIL $id: see $work/eqy.log"
    failed=1
  fi
done
exit $failed
