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
