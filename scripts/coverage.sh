#!/usr/bin/env bash
# ============================================================================
# coverage.sh : coverage run of the CI tests, merged
# ============================================================================
# usage: coverage.sh "<tests>" <build dir> <jobs> "<verilator command>"
set -u
tests=($1)
build=$(realpath -m "$2")
jobs=${3:-3}
# Verilator builds share the machine, so at most three run at a time
build_jobs=$((jobs < 3 ? jobs : 3))
# EL_COVERAGE compiles the test plan covergroups of the testbench
verilator="$4 --coverage-line --coverage-user +define+EL_COVERAGE"
root=$PWD
mkdir -p "$build/dat" "$build/run" "$build/logs"
rm -f "$build"/dat/*.dat

# Simulators and inputs first, as in run_tests.sh
prereqs=$(make -pnq BUILD="$build/work" 2>/dev/null | python3 -c '
import re, sys
wanted = set(sys.argv[1:])
found = []
for line in sys.stdin:
    match = re.match(r"^test-([A-Za-z0-9_-]+): (.*)$", line)
    if match and match.group(1) in wanted:
        found += [item for item in match.group(2).split() if "/" in item]
print(" ".join(sorted(set(found))))
' "${tests[@]}")
echo "building $(echo "$prereqs" | wc -w) simulators and inputs with coverage"
if ! make --no-print-directory -k -j "$build_jobs" BUILD="$build/work" VERILATOR="$verilator" \
  $prereqs >"$build/logs/build.log" 2>&1; then
  echo "some builds failed ($build/logs/build.log); their tests fail below"
fi

# Each test runs in a directory of its own, because every simulator writes
# coverage.dat into its working directory.
run_one() {
  local name=$1 build=$2 root=$3 verilator=$4
  local dir="$build/run/$name"
  local start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  for item in "$root"/*; do ln -s "$item" "$dir/"; done
  if make --no-print-directory -C "$dir" BUILD="$build/work" VERILATOR="$verilator" \
    "test-$name" >"$build/logs/$name.log" 2>&1 &&
    ! grep -Eq '(^|[^A-Za-z])FAIL([^A-Za-z]|$)|%Error|%Fatal' "$build/logs/$name.log"; then
    echo "PASS $name $((SECONDS - start))s"
  else
    echo "FAIL $name $((SECONDS - start))s"
  fi
  [ -f "$dir/coverage.dat" ] && mv "$dir/coverage.dat" "$build/dat/$name.dat"
  rm -rf "$dir"
}
export -f run_one

results=$(printf '%s\n' "${tests[@]}" |
  xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$root" "$verilator")
echo "$results" | sort -k2
failed=$(echo "$results" | grep -c '^FAIL' || true)

# Merge
shopt -s nullglob
files=("$build"/dat/*.dat)
if [ "${#files[@]}" -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${files[@]}" || exit 1
echo "merged ${#files[@]} coverage files"
if [ "$failed" -ne 0 ]; then
  echo "$failed tests failed under coverage"
  exit 1
fi
