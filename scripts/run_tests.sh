#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run make test targets in parallel
# ============================================================================
# usage: run_tests.sh "<tests>" "<known-issue tests>" <jobs> <build folder>
#        run_tests.sh --one <test> <log folder>
set -u

# ----------------------------------------------------------------------------
# One test, called by the generated rules
# ----------------------------------------------------------------------------
if [ "${1:-}" = --one ]; then
  name=$2
  logdir=$3
  start=$SECONDS
  # a FAIL line or a simulator error counts even when the exit status is 0
  if make --no-print-directory "test-$name" >"$logdir/$name.log" 2>&1 &&
    ! grep -Eq '(^|[^A-Za-z])FAIL([^A-Za-z]|$)|%Error|%Fatal' "$logdir/$name.log"; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  echo "$verdict $name $((SECONDS - start))s" | tee "$logdir/$name.verdict"
  exit 0
fi

tests=($1)
known=" $2 "
jobs=${3:-4}
build=${4:-build}
logdir=$build/logs

if [ "${#tests[@]}" -eq 0 ]; then
  echo "no tests defined"
  exit 1
fi
rm -rf "$logdir"
mkdir -p "$logdir"

# ----------------------------------------------------------------------------
# Rules: one verdict file per test, after the simulators and inputs it needs
# ----------------------------------------------------------------------------
# Tests of the top-level simulators go first, so that their long builds
# start at once and the unit builds and tests fill the other job slots.
make -pnq 2>/dev/null | python3 -c '
import re, sys
logdir, wanted = sys.argv[1], sys.argv[2:]
needs = {}
for line in sys.stdin:
    match = re.match(r"^test-([A-Za-z0-9_-]+): (.*)$", line)
    if match and match.group(1) in wanted:
        needs[match.group(1)] = [item for item in match.group(2).split() if "/" in item]
order = sorted(wanted, key=lambda name: not any("/tb/top" in item for item in needs.get(name, [])))
print(".PHONY: verdicts")
print("verdicts: " + " ".join(f"{logdir}/{name}.verdict" for name in order))
for name in order:
    print(f"{logdir}/{name}.verdict: " + " ".join(needs.get(name, [])))
    print(f"\t@scripts/run_tests.sh --one {name} {logdir}")
' "$logdir" "${tests[@]}" >"$logdir/tests.mk"

echo "running ${#tests[@]} tests on $jobs jobs (builds in $logdir/build.log)"
make --no-print-directory -k -j "$jobs" -f Makefile -f "$logdir/tests.mk" verdicts \
  >"$logdir/build.log" 2>&1

# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------
# A test without a verdict could not be built, and fails.
results=$(for name in "${tests[@]}"; do
  if [ -f "$logdir/$name.verdict" ]; then
    cat "$logdir/$name.verdict"
  else
    echo "FAIL $name not-built"
  fi
done)
echo "$results" | sort -k2

passed=0
failed=0
known_failed=0
while read -r verdict name how; do
  [ -z "${verdict:-}" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    case "$known" in *" $name "*) echo "note: known-issue test $name now passes" ;; esac
  else
    case "$known" in
      *" $name "*) known_failed=$((known_failed + 1)); echo "known issue: $name (doc/known_issues.rst)" ;;
      *)
        failed=$((failed + 1))
        if [ "$how" = not-built ]; then
          echo "---- $name was not built (errors in $logdir/build.log)"
          grep -E '%Error|Error [0-9]+|error:' "$logdir/build.log" | head -n 20
        else
          echo "---- $name (last lines of $logdir/$name.log)"
          tail -n 20 "$logdir/$name.log"
        fi
        ;;
    esac
  fi
done <<<"$results"

echo "known-issue tests failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
