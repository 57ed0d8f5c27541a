#!/usr/bin/env bash
# lint, test, elab, mutants, formal and coverage, with one closing count.
set -u
build="${BUILD:-build}"
mkdir -p "$build"
total_pass=0
total_fail=0

stage_start=$SECONDS
stage_time() {
  echo "CI STAGE $1 took $((SECONDS - stage_start)) s"
  stage_start=$SECONDS
}

tally() {
  local log="$1"
  local line
  line=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "no closing count in $log"
    total_fail=$((total_fail + 1))
    return
  fi
  total_pass=$((total_pass + $(echo "$line" | awk '{print $1}')))
  total_fail=$((total_fail + $(echo "$line" | awk '{print $3}')))
}

bash scripts/lint.sh 2>&1 | tee "$build/ci_lint.log"
tally "$build/ci_lint.log"
stage_time lint

bash scripts/run_tests.sh 2>&1 | tee "$build/ci_test.log"
tally "$build/ci_test.log"
stage_time test

if bash scripts/elab.sh 2>&1 | tee "$build/ci_elab.log" | grep -q '^ELAB PASS'; then
  total_pass=$((total_pass + 1))
else
  total_fail=$((total_fail + 1))
fi
cat "$build/ci_elab.log"
stage_time elab

python3 scripts/mutants.py run --ci 2>&1 | tee "$build/ci_mutants.log"
tally "$build/ci_mutants.log"
stage_time mutants

bash dv/formal/run_formal.sh 2>&1 | tee "$build/ci_formal.log"
tally "$build/ci_formal.log"
stage_time formal

# The coverage stage reads the top-level and unit builds and runs of the test stage instead of repeating them.
if COV_FROM_TESTS=1 bash scripts/coverage.sh 2>&1 | tee "$build/ci_coverage.log" | grep -q '^COVERAGE PASS'; then
  total_pass=$((total_pass + 1))
else
  total_fail=$((total_fail + 1))
fi
grep -E '^(COVERAGE|COVER |total|cover points)' "$build/ci_coverage.log"
stage_time coverage

echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
