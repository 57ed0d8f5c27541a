#!/usr/bin/env bash
# Runs every unit and top-level suite and counts TEST PASS / TEST FAIL lines.
# A failing test named in dv/known_issues.txt is reported as known and does not fail the run.
set -u
build="${BUILD:-build}"
mkdir -p "$build/test"
log="$build/test/all.log"
: >"$log"
known_file=dv/known_issues.txt

suites=()
for mk in dv/unit/*/run.mk; do
  [ -f "$mk" ] && suites+=("$mk")
done
[ -f dv/formal/run.mk ] && suites+=(dv/formal/run.mk)
[ -f dv/top/run.mk ] && suites+=(dv/top/run.mk)
if [ "${#suites[@]}" -eq 0 ]; then
  echo "no test suites found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Suites run side by side, the top level first because its build is the longest.
jobs="${TEST_JOBS:-4}"
run_suite() {
  local mk="$1"
  local name
  name=$(basename "$(dirname "$mk")")
  local slog="$build/test/$name.log"
  make --no-print-directory -f "$mk" BUILD="$build" run >"$slog" 2>&1
  echo $? >"$build/test/$name.rc"
}
export -f run_suite
export build
ordered=()
for mk in "${suites[@]}"; do
  [ "$mk" = dv/top/run.mk ] && ordered=("$mk" "${ordered[@]}") || ordered+=("$mk")
done
printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -I{} bash -c 'run_suite {}'

for mk in "${suites[@]}"; do
  name=$(basename "$(dirname "$mk")")
  slog="$build/test/$name.log"
  rc=$(cat "$build/test/$name.rc" 2>/dev/null || echo 1)
  grep -E '^(TEST (PASS|FAIL)|MEASURE) ' "$slog" | tee -a "$log"
  if [ "$rc" -ne 0 ] && ! grep -q '^TEST FAIL' "$slog"; then
    echo "TEST FAIL suite_$name: exited $rc without a test verdict" | tee -a "$log"
    tail -n 15 "$slog"
  elif ! grep -qE '^TEST (PASS|FAIL)' "$slog"; then
    echo "TEST FAIL suite_$name: no test ran" | tee -a "$log"
  fi
done

passed=$(grep -c '^TEST PASS' "$log")
failed=0
known=0
while read -r line; do
  test_name=$(echo "$line" | sed -E 's/^TEST FAIL ([^: ]+).*/\1/')
  if [ -f "$known_file" ] && grep -qE "^${test_name}([[:space:]]|$)" "$known_file"; then
    known=$((known + 1))
    echo "KNOWN ISSUE $test_name"
  else
    failed=$((failed + 1))
  fi
done < <(grep '^TEST FAIL' "$log")

echo "known issues failing: $known (listed in dv/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
