#!/usr/bin/env bash
# One unit suite built with coverage: scripts/unit_coverage.sh <run.mk> <empty folder>
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mk="$1"
dir="$2"
name=$(basename "$(dirname "$mk")")
# Unit builds also count toggles, for cover points on single signals. The top level does not,
# because toggle counting over its release-size arrays would slow every test severalfold.
cov_flags="--coverage-line --coverage-user --coverage-toggle"

# COMMANDS
# The suite runs from its makefile's own commands, with coverage flags added to every Verilator
# call and a coverage file named after each simulation binary with a random number added, because
# a binary run in a shell loop would otherwise overwrite its own data. A makefile without a run
# target is taken through its first phony target.
target=run
grep -qE '^run:' "$mk" || target=$(sed -nE 's/^\.PHONY:[[:space:]]*([^[:space:]]+).*/\1/p' "$mk" | head -n 1)
make --no-print-directory -n -f "$mk" BUILD="$dir" "$target" >"$dir/commands.raw" 2>"$dir/commands.err"
if [ ! -s "$dir/commands.raw" ]; then
  echo "TEST FAIL cov_unit_$name: no commands from $mk $target"
  exit 1
fi
sed -E -e "s/^([[:space:]]*)verilator /\1verilator $cov_flags /" \
  -e 's#^([[:space:]]*)([^[:space:]]+)( .*)?\+verilator\+rand\+reset\+2#\1\2\3+verilator+rand+reset+2 +verilator+coverage+file+\2.$RANDOM$RANDOM.cov.dat#' \
  "$dir/commands.raw" >"$dir/commands.sh"

# STEPS
# Each recipe line, with its continuation lines, runs in a shell of its own, and the first one
# that fails ends the suite with its status, as under make.
awk -v dir="$dir" '
  !open { count++; file = sprintf("%s/step_%03d.sh", dir, count); open = 1 }
  { print > file }
  !/\\$/ { close(file); open = 0 }
' "$dir/commands.sh"
for step in "$dir"/step_*.sh; do
  bash "$step" || exit $?
done
