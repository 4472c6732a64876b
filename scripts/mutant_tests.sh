#!/usr/bin/env bash
# ============================================================================
# mutant_tests.sh : test targets of one tree up to the first failure
# ============================================================================
# usage: mutant_tests.sh <tree> <test target>...
set -uo pipefail
tree=$1
shift
fail='(^|[^A-Za-z])FAIL([^A-Za-z]|$)|%Error|%Fatal'
# The tree's own make runs alone, whatever the calling make was given
unset MAKEFLAGS MFLAGS MAKELEVEL
mkdir -p "$tree/build/mutant"
[ $# -gt 0 ] || { echo "not-run none no test target"; exit 0; }

for test in "$@"; do
  log=$tree/build/mutant/$test

  # Prerequisites first, so that a build failure is never a kill
  needs=$(make -C "$tree" -pq "$test" 2>/dev/null | sed -n "s/^$test:\([^|]*\).*/\1/p" | head -n 1)
  timeout -k 30 "$MUTANT_BUILD_TIMEOUT" make -C "$tree" $needs > "$log.build" 2>&1 ||
    { echo "no-build $test $(grep -m 1 '%Error' "$log.build")"; exit 0; }

  # grep ends the run at the first failure line by closing the pipe
  timeout -k 30 "$MUTANT_TIMEOUT" make -C "$tree" "$test" 2>&1 | tee "$log.log" |
    grep -m 1 -E "$fail" > "$log.fail"
  status=${PIPESTATUS[0]}
  [ -s "$log.fail" ] && { echo "killed $test $(cut -c 1-160 "$log.fail")"; exit 0; }
  [ "$status" -eq 124 ] || [ "$status" -eq 137 ] && { echo "timeout $test after $MUTANT_TIMEOUT s"; exit 0; }
  [ "$status" -eq 0 ] || { echo "killed $test exit status $status"; exit 0; }
done
echo passed
