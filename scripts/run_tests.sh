#!/usr/bin/env bash
# Runs every unit and top-level suite and counts TEST PASS / TEST FAIL lines.
# A failure that an entry of dv/known_issues.txt names is reported as known and does not fail the run.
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

make_var() {
  make --no-print-directory -f "$1" "${@:3}" --eval "print-var: ; @echo \$($2)" print-var
}

jobs="${TEST_JOBS:-$(nproc)}"

# TOP-LEVEL BUILD
# The top level is built once with line coverage, into the folder that scripts/coverage.sh reads,
# and every test writes its own coverage file there. CI then runs these tests once for both stages.
# Coverage counting slows the runs, so the test time-out is doubled.
case "$build" in /*) build_abs="$build" ;; *) build_abs="$PWD/$build" ;; esac
cov_out="$build_abs/coverage"
top_build="$cov_out"
mkdir -p "$top_build/dat"
rm -f "$top_build"/dat/top_*.dat
top_flags="$(make_var dv/top/run.mk TOP_FLAGS JOBS="$jobs") --coverage-line --coverage-user"
top_args=(BUILD="$top_build" TOP_FLAGS="$top_flags"
  RUN_FLAGS="$(make_var dv/top/run.mk RUN_FLAGS) +verilator+coverage+file+$top_build/dat/top_\$*.dat"
  TEST_TIMEOUT="$((2 * $(make_var dv/top/run.mk TEST_TIMEOUT)))")

# UNIT SUITES
# The unit suites that scripts/coverage.sh measures are built with coverage here, into its folder,
# so that CI builds and runs them once for both stages. reg_arb and the formal twins are not measured.
covered_suite() {
  case "$1" in dv/unit/reg_arb/*) return 1 ;; dv/unit/*) return 0 ;; esac
  return 1
}
rm -rf "$cov_out/unit"
mkdir -p "$cov_out/unit"

# Suites run side by side, the top level first because its build is the longest.
run_suite() {
  local mk="$1"
  local name
  name=$(basename "$(dirname "$mk")")
  local slog="$build/test/$name.log"
  if [ "$mk" = dv/top/run.mk ]; then
    make --no-print-directory -f "$mk" "${top_args[@]}" JOBS="$jobs" run >"$slog" 2>&1
    local rc=$?
    # The other CI seeds run on the same binary. Their coverage data is kept apart from seed 1's.
    local extra
    extra=$(make_var "$mk" CI_SEEDS | tr ' ' '\n' | grep -vx 1 | tr '\n' ' ')
    if [ -n "${extra// /}" ]; then
      mkdir -p "$top_build/seed_dat"
      make --no-print-directory -f "$mk" "${top_args[@]}" JOBS="$jobs" SEEDS="$extra" \
        SEED_RUN_EXTRA="+verilator+coverage+file+$top_build/seed_dat/\$\${seed}_\$\${test}.dat" \
        seeds >>"$slog" 2>&1 || rc=1
    fi
    echo $rc >"$build/test/$name.rc"
    return
  elif covered_suite "$mk"; then
    mkdir -p "$cov_out/unit/$name"
    bash scripts/unit_coverage.sh "$mk" "$cov_out/unit/$name" >"$cov_out/unit/$name/run.log" 2>&1
    echo $? >"$build/test/$name.rc"
    cp "$cov_out/unit/$name/run.log" "$slog"
    return
  else
    make --no-print-directory -f "$mk" BUILD="$build" run >"$slog" 2>&1
  fi
  echo $? >"$build/test/$name.rc"
}

ordered=()
for mk in "${suites[@]}"; do
  [ "$mk" = dv/top/run.mk ] && ordered=("$mk" "${ordered[@]}") || ordered+=("$mk")
done
running=0
for mk in "${ordered[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_suite "$mk" &
  running=$((running + 1))
done
wait

# VERDICTS
# Each failure and each of its error lines is kept with the seed of its suite, for lines that do
# not name their own seed.
failures="$build/test/failures.txt"
errors="$build/test/errors.txt"
: >"$failures"
: >"$errors"
for mk in "${suites[@]}"; do
  name=$(basename "$(dirname "$mk")")
  slog="$build/test/$name.log"
  rc=$(cat "$build/test/$name.rc" 2>/dev/null || echo 1)
  suite_seed=$(make_var "$mk" SEED 2>/dev/null)
  grep -E '^(TEST (PASS|FAIL|ERROR)|MEASURE) ' "$slog" | tee -a "$log"
  if [ "$rc" -ne 0 ] && ! grep -q '^TEST FAIL' "$slog"; then
    echo "TEST FAIL suite_$name: exited $rc without a test verdict" | tee -a "$log"
    tail -n 15 "$slog"
  elif ! grep -qE '^TEST (PASS|FAIL)' "$slog"; then
    echo "TEST FAIL suite_$name: no test ran" | tee -a "$log"
  fi
  grep -E '^TEST FAIL ' "$slog" | sed "s/^/${suite_seed:--}\t/" >>"$failures"
  grep -E '^TEST ERROR ' "$slog" | sed "s/^/${suite_seed:--}\t/" >>"$errors"
done
grep -E '^TEST FAIL suite_' "$log" | sed 's/^/-\t/' >>"$failures"

# KNOWN ISSUES
# An entry is a test, a seed and a text, split by tabs. A failure of that test on that seed is
# known when its TEST FAIL line and every TEST ERROR line of the same run contain the text of one
# of the test's entries for the seed. Any other line fails the run.
test_of() { sed -E 's/^TEST (FAIL|ERROR) ([^: ]+).*/\2/' <<<"$1"; }
seed_of() {
  local seed
  seed=$(sed -nE 's/^TEST (FAIL|ERROR) [^: ]+ seed ([0-9]+):.*/\2/p' <<<"$1")
  echo "${seed:-$2}"
}

covered() {
  local test_name="$1" seed="$2" line="$3" entry_test entry_seed entry_text reason
  while IFS=$'\t' read -r entry_test entry_seed entry_text reason; do
    [ "$entry_test" = "$test_name" ] && [ "$entry_seed" = "$seed" ] && [ -n "$entry_text" ] &&
      [[ "$line" == *"$entry_text"* ]] && return 0
  done < <(grep -v '^#' "$known_file" 2>/dev/null)
  return 1
}

known_failure() {
  local test_name="$1" seed="$2" fail_line="$3" suite_seed line missed=""
  grep -q "^$test_name"$'\t' "$known_file" 2>/dev/null || return 1
  covered "$test_name" "$seed" "$fail_line" || missed+="  $fail_line"$'\n'
  while IFS=$'\t' read -r suite_seed line; do
    [ "$(test_of "$line")" = "$test_name" ] && [ "$(seed_of "$line" "$suite_seed")" = "$seed" ] ||
      continue
    covered "$test_name" "$seed" "$line" || missed+="  $line"$'\n'
  done <"$errors"
  [ -z "$missed" ] && return 0
  printf 'NOT KNOWN %s seed %s, lines that no entry of the test and seed covers:\n%s' \
    "$test_name" "$seed" "$missed"
  return 1
}

passed=$(grep -c '^TEST PASS' "$log")
failed=0
known=0
while IFS=$'\t' read -r suite_seed line; do
  test_name=$(test_of "$line")
  seed=$(seed_of "$line" "$suite_seed")
  if known_failure "$test_name" "$seed" "$line"; then
    known=$((known + 1))
    echo "KNOWN ISSUE $test_name seed $seed"
  else
    failed=$((failed + 1))
  fi
done <"$failures"

echo "known issues failing: $known (listed in dv/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
