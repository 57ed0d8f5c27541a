#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

build="${BUILD:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/coverage"
seed="${SEED:-1}"
jobs="${COV_JOBS:-$(nproc)}"
from_tests="${COV_FROM_TESTS:-0}"
test_timeout="${COV_TEST_TIMEOUT:-1200}"
line_goal=90
branch_goal=90
exclusions=dv/coverage/exclusions.txt
cover_points=dv/coverage/cover_points.txt
cov_flags="--coverage-line --coverage-user"
mkdir -p "$out/dat" "$out/unit" "$out/top"

# Read a variable of a makefile as make sees it.
make_var() {
  make --no-print-directory -f "$1" "${@:3}" --eval "print-var: ; @echo \$($2)" print-var
}

# Builds and runs every test. COV_REPORT_ONLY=1 skips this and reports the last run's data again,
# for instance after an edit of the exclusions or the cover points.
collect() {
  # TOP-LEVEL BUILD
  # The top level is built by its own makefile into our folder, so the flags and sources stay those of make test.
  # With COV_FROM_TESTS=1 the builds and runs of scripts/run_tests.sh in the same folder are used,
  # for the top level and the unit suites alike.
  top_mk=dv/top/run.mk
  top_flags="$(make_var $top_mk TOP_FLAGS JOBS="$jobs") $cov_flags"
  run_flags=$(make_var $top_mk RUN_FLAGS)
  top_tests=$(make_var $top_mk TOP_TESTS)
  top_bin="$out/top/obj/Vokn_tb_top"
  top_build=""
  if [ "$from_tests" != 1 ]; then
    echo "coverage: building the top level in $out/top"
    make --no-print-directory -f $top_mk BUILD="$out" TOP_FLAGS="$top_flags" build &
    top_build=$!
  fi

  # UNIT SUITES
  # reg_arb is left out: its rate runs take millions of cycles at release sizes, which coverage
  # counting would slow severalfold, and both of its units have suites of their own.
  # scripts/run_tests.sh runs the same list.
  unit_suite() {
    local mk="$1"
    local name
    name=$(basename "$(dirname "$mk")")
    local dir="$out/unit/$name"
    if [ "$from_tests" != 1 ]; then
      rm -rf "$dir"
      mkdir -p "$dir"
      bash scripts/unit_coverage.sh "$mk" "$dir" >"$dir/run.log" 2>&1
    fi
    if [ ! -f "$dir/run.log" ]; then
      echo "TEST FAIL cov_unit_$name: no run log in $dir"
    else
      grep -E '^TEST (PASS|FAIL) ' "$dir/run.log" || echo "TEST FAIL cov_unit_$name: no verdict, see $dir/run.log"
    fi
    [ -n "$(find "$dir" -name '*.cov.dat' 2>/dev/null)" ] || echo "COVERAGE DATA MISSING unit_$name"
  }
  export -f unit_suite
  export out from_tests
  ls dv/unit/*/run.mk | grep -v '^dv/unit/reg_arb/' |
    xargs -P "$jobs" -I{} bash -c 'unit_suite {}' >"$out/unit/verdicts.txt" &
  unit_runs=$!

  # A failed build can leave an older binary behind, so no test runs then.
  top_built=1
  if [ -n "$top_build" ] && ! wait $top_build; then
    top_built=0
  fi

  # TOP-LEVEL TESTS
  top_verdict() {
    local name="$1"
    local log="$out/top/$name.log"
    local asserts
    if [ ! -f "$log" ]; then
      echo "TEST FAIL top_$name: no log"
    elif asserts=$(grep -c 'Assertion failed' "$log") && [ "$asserts" -ne 0 ]; then
      echo "TEST FAIL top_$name: $asserts assertion failures"
    elif grep -qE '^TEST (PASS|FAIL) ' "$log"; then
      grep -E '^TEST (PASS|FAIL) ' "$log"
    else
      echo "TEST FAIL top_$name: no verdict, see $log"
    fi
    [ -s "$out/dat/top_$name.dat" ] || echo "COVERAGE DATA MISSING top_$name"
  }
  top_test() {
    local name="$1"
    rm -f "$out/dat/top_$name.dat"
    timeout "$test_timeout" "$top_bin" +TEST="$name" +SEED="$seed" $run_flags \
      +verilator+coverage+file+"$out/dat/top_$name.dat" >"$out/top/$name.log" 2>&1
    top_verdict "$name"
  }
  export -f top_test top_verdict
  export top_bin seed run_flags test_timeout
  if [ "$from_tests" = 1 ]; then
    for name in $top_tests; do
      top_verdict "$name"
    done >"$out/top/verdicts.txt"
  elif [ "$top_built" -eq 1 ]; then
    echo $top_tests | tr ' ' '\n' | xargs -P "$jobs" -I{} bash -c 'top_test {}' >"$out/top/verdicts.txt"
  else
    echo "COVERAGE DATA MISSING top: build failed, see $out/top/build.log" >"$out/top/verdicts.txt"
  fi
  wait $unit_runs
  cat "$out/unit/verdicts.txt" "$out/top/verdicts.txt" | tee "$out/verdicts.txt"
}

if [ "${COV_REPORT_ONLY:-0}" != 1 ]; then
  collect
fi

# MERGE
# Points are counted per source line, not per instance or parameter set, so the point number,
# hierarchy and module copy are taken out of every key, and absolute source paths are made
# relative. The same point from two builds or two instances then adds up in the merge.
rm -f "$out"/dat/unit_*.dat
for dat in $(find "$out/unit" -name '*.cov.dat'); do
  relative="${dat#"$out"/unit/}"
  cp "$dat" "$out/dat/unit_${relative//\//_}"
done
for dat in "$out"/dat/*.dat; do
  [ -e "$dat" ] || continue
  sed -i -E -e "s#\x01f\x02$root/#\x01f\x02#" -e 's#\x01n\x02[0-9]+##' \
    -e 's#\x01h\x02[^\x01\x27]*##' -e 's#(\x01page\x02v_[a-z]+)/[^\x01]*#\1#' "$dat"
done
dat_count=$(ls "$out"/dat/*.dat 2>/dev/null | wc -l)
if [ "$dat_count" -eq 0 ]; then
  echo "COVERAGE FAIL: no coverage data was written"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat >"$out/merge.log" 2>&1 || {
  tail -n 5 "$out/merge.log"
  echo "COVERAGE FAIL: verilator_coverage could not merge $dat_count files"
  exit 1
}

# Toggle points are kept apart, as lines of file, signal transition and count.
toggle_key='\x01t\x02toggle\x01'
grep -a -v -P "$toggle_key" "$out/merged.dat" >"$out/merged_lines.dat"
grep -a -P "$toggle_key" "$out/merged.dat" |
  sed -E 's/^C .\x01f\x02([^\x01]*)\x01.*\x01o\x02([^\x01\x27]*).*\x27 ([0-9]+)$/\1 \2 \3/' >"$out/toggles.txt"
verilator_coverage --write-info "$out/merged.info" "$out/merged_lines.dat" >>"$out/merge.log" 2>&1 || {
  tail -n 5 "$out/merge.log"
  echo "COVERAGE FAIL: verilator_coverage could not write $out/merged.info"
  exit 1
}
for dat in "$out"/dat/top_*.dat; do
  [ -e "$dat" ] || continue
  verilator_coverage --write-info "${dat%.dat}.info" "$dat" >>"$out/merge.log" 2>&1
done

# REPORT
rm -f "$out/missed.txt"
touch "$out/missed.txt"
# Per file figures for rtl/units and rtl/common after the exclusions.
awk -v line_goal=$line_goal -v branch_goal=$branch_goal -v missed="$out/missed.txt" '
  FILENAME == ARGV[1] {
    if ($0 ~ /^[[:space:]]*(#|$)/) next
    excl_count++
    excl_file[excl_count] = $1
    split($2, range, "-")
    excl_first[excl_count] = ($2 == "*") ? 0 : range[1]
    excl_last[excl_count] = ($2 == "*") ? 1e9 : (range[2] == "" ? range[1] : range[2])
    next
  }
  /^SF:/ { file = substr($0, 4); next }
  /^DA:/ || /^BRDA:/ {
    if (file !~ /^rtl\/(units|common)\//) next
    split(substr($0, index($0, ":") + 1), field, ",")
    line = field[1]
    count = (/^DA:/) ? field[2] : field[4]
    for (i = 1; i <= excl_count; i++)
      if (file == excl_file[i] && line >= excl_first[i] && line <= excl_last[i]) {
        excluded[file]++
        next
      }
    files[file] = 1
    if (/^DA:/) {
      lines[file]++
      if (count > 0) lines_hit[file]++
      else print file ":" line " line" >missed
    } else {
      branches[file]++
      if (count != "-" && count > 0) branches_hit[file]++
      else print file ":" line " branch " field[3] >missed
    }
  }
  function pct(hit, total) { return total == 0 ? 100 : 100 * hit / total }
  END {
    printf "%-36s %15s %7s %15s %7s %9s\n", "file", "lines", "", "branches", "", "excluded"
    for (f in files) list[++count_files] = f
    for (i = 1; i <= count_files; i++)
      for (j = i + 1; j <= count_files; j++)
        if (list[j] < list[i]) { t = list[i]; list[i] = list[j]; list[j] = t }
    for (i = 1; i <= count_files; i++) {
      f = list[i]
      printf "%-36s %6d / %6d %6.1f%% %6d / %6d %6.1f%% %9d\n", f, lines_hit[f], lines[f],
        pct(lines_hit[f], lines[f]), branches_hit[f], branches[f], pct(branches_hit[f], branches[f]),
        excluded[f]
      all_lines += lines[f]; all_lines_hit += lines_hit[f]
      all_branches += branches[f]; all_branches_hit += branches_hit[f]
    }
    line_pct = pct(all_lines_hit, all_lines)
    branch_pct = pct(all_branches_hit, all_branches)
    printf "%-36s %6d / %6d %6.1f%% %6d / %6d %6.1f%%\n", "total", all_lines_hit, all_lines, line_pct,
      all_branches_hit, all_branches, branch_pct
    failed = (count_files == 0)
    if (line_pct < line_goal) { failed = 1; printf "line coverage %.1f%% is below %d%%\n", line_pct, line_goal }
    if (branch_pct < branch_goal) { failed = 1; printf "branch coverage %.1f%% is below %d%%\n", branch_pct, branch_goal }
    printf "lines and branches never run are listed in %s\n", missed
    exit failed
  }
' "$exclusions" "$out/merged.info" | tee "$out/report.txt"
status=${PIPESTATUS[0]}

# COVER POINTS
# Every term of a point must hold: test=<name> passed, line=<file>:<regex> ran (in that test's own
# data when the point names a top-level test, in the merged data otherwise), and
# toggle=<file>:<signal> rose in a unit run. A line is named by a pattern so that it follows edits.
line_ran() {
  local info="$1" file="$2" number="$3"
  awk -v file="$file" -v number="$number" '
    /^SF:/ { current = substr($0, 4) }
    current == file && /^DA:/ {
      split(substr($0, 4), field, ",")
      if (field[1] == number && field[2] > 0) found = 1
    }
    END { exit !found }
  ' "$info"
}

echo "" | tee -a "$out/report.txt"
set -f
while read -r name terms; do
  case "$name" in "" | \#*) continue ;; esac
  info="$out/merged.info"
  for term in $terms; do
    case "$term" in test=top_*) [ -f "$out/dat/${term#test=}.info" ] && info="$out/dat/${term#test=}.info" ;; esac
  done
  missing=""
  for term in $terms; do
    value="${term#*=}"
    case "$term" in
      test=*)
        grep -qE "^TEST PASS ${value}\$" "$out/verdicts.txt" || missing="$missing, $value did not pass"
        ;;
      line=*)
        file="${value%%:*}"
        number=$(grep -n -m 1 -E "${value#*:}" "$file" 2>/dev/null | cut -d: -f1)
        if [ -z "$number" ]; then
          missing="$missing, no line of $file matches"
        elif ! line_ran "$info" "$file" "$number"; then
          missing="$missing, $file:$number never ran"
        fi
        ;;
      toggle=*)
        grep -qE "^${value%%:*} ${value#*:}:0->1 [1-9]" "$out/toggles.txt" ||
          missing="$missing, ${value#*:} never rose"
        ;;
      *) missing="$missing, unknown term $term" ;;
    esac
  done
  if [ -z "$missing" ]; then
    echo "COVER HIT  $name"
  else
    echo "COVER MISS $name: ${missing#, }"
  fi
done <"$cover_points" | tee -a "$out/report.txt"
set +f
points_hit=$(grep -c '^COVER HIT ' "$out/report.txt")
points=$(grep -cE '^COVER (HIT|MISS) ' "$out/report.txt")
echo "cover points hit: $points_hit of $points" | tee -a "$out/report.txt"

missing_data=$(grep -c '^COVERAGE DATA MISSING' "$out/verdicts.txt")
failed_tests=$(grep -c '^TEST FAIL' "$out/verdicts.txt")
echo "tests failed: $failed_tests, runs without coverage data: $missing_data" | tee -a "$out/report.txt"

if [ "$status" -eq 0 ] && [ "$missing_data" -eq 0 ] && [ "$points" -gt 0 ] &&
  [ "$points_hit" -eq "$points" ]; then
  echo "COVERAGE PASS" | tee -a "$out/report.txt"
  exit 0
fi
echo "COVERAGE FAIL" | tee -a "$out/report.txt"
exit 1
