#!/usr/bin/env bash
# Runs every SymbiYosys task under dv/formal side by side. Run from the repository root.
set -u
export TMPDIR=/tmp
root="$(cd "$(dirname "$0")" && pwd)"
out="${BUILD:-build}/formal"
case "$out" in /*) ;; *) out="$PWD/$out" ;; esac
jobs="${FORMAL_JOBS:-$(nproc)}"
only="${FORMAL_ONLY:-}"
mkdir -p "$out"

command -v sby >/dev/null || { echo "FORMAL FAIL sby not found"; echo "0 passed, 1 failed"; exit 1; }

# TASK LIST
: >"$out/tasks.txt"
for sby_file in "$root"/*/*.sby; do
  proof="$(basename "$sby_file" .sby)"
  if [ -n "$only" ] && ! grep -qw "$proof" <<<"${only//,/ }"; then
    continue
  fi
  tasks="$(sby --dumptasks "$sby_file" 2>/dev/null)"
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    echo "$sby_file $task" >>"$out/tasks.txt"
  done
done
if [ ! -s "$out/tasks.txt" ]; then
  echo "FORMAL FAIL no task found"
  echo "0 passed, 1 failed"
  exit 1
fi

# ONE TASK
run_task() {
  local sby_file="$1"
  local task="$2"
  local proof name cfg mode depth status started
  proof="$(basename "$sby_file" .sby)"
  name="$proof"
  local args=()
  if [ "$task" != "-" ]; then
    name="${proof}_${task}"
    args=("$task")
  fi
  cfg="$(sby --dumpcfg "$sby_file" "${args[@]}" 2>/dev/null)"
  mode="$(awk '$1 == "mode" { print $2 }' <<<"$cfg" | tail -n 1)"
  depth="$(awk '$1 == "depth" { print $2 }' <<<"$cfg" | tail -n 1)"

  # sby resolves [files] against the folder of the .sby file
  started=$SECONDS
  (cd "$(dirname "$sby_file")" &&
    sby -f -d "$out/$name" "$(basename "$sby_file")" "${args[@]}" >"$out/$name.log" 2>&1)
  status="$(awk 'NR == 1 { print $1 }' "$out/$name/status" 2>/dev/null)"
  local took="$((SECONDS - started)) s"

  if [ "$status" = "PASS" ] && [ "$mode" = "prove" ]; then
    echo "FORMAL PASS $name (proof, $took)"
  elif [ "$status" = "PASS" ] && [ "$mode" = "bmc" ]; then
    echo "FORMAL PASS $name (bmc depth ${depth:-20}, $took)"
  elif [ "$status" = "PASS" ] && [ "$mode" = "cover" ]; then
    echo "FORMAL PASS $name (cover depth ${depth:-20}, $took)"
  else
    echo "FORMAL FAIL $name (${status:-ERROR} after $took, see $out/$name.log)"
  fi
}
export -f run_task
export out

xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"' <"$out/tasks.txt" | tee "$out/verdicts.txt"

pass=$(grep -c '^FORMAL PASS' "$out/verdicts.txt")
fail=$(grep -c '^FORMAL FAIL' "$out/verdicts.txt")
expected=$(wc -l <"$out/tasks.txt")
if [ $((pass + fail)) -ne "$expected" ]; then
  echo "FORMAL FAIL $((expected - pass - fail)) tasks gave no verdict"
  fail=$((expected - pass))
fi
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
