#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run make test targets in parallel and tally
# ============================================================================
# usage: run_tests.sh "<tests>" "<known-issue tests>" <jobs>
set -u
tests=($1)
known=" $2 "
jobs=${3:-4}
logdir=build/logs
mkdir -p "$logdir"

# Build every simulator and input file first in one make, so that tests that
# share a binary never build it twice at the same time.
prereqs=$(make -pnq 2>/dev/null | python3 -c '
import re, sys
wanted = set(sys.argv[1:])
found = []
for line in sys.stdin:
    match = re.match(r"^test-([A-Za-z0-9_-]+): (.*)$", line)
    if match and match.group(1) in wanted:
        found += [item for item in match.group(2).split() if "/" in item]
print(" ".join(sorted(set(found))))
' "${tests[@]}")
echo "building $(echo "$prereqs" | wc -w) simulators and inputs"
if ! make --no-print-directory -k -j "$jobs" $prereqs >"$logdir/build.log" 2>&1; then
  echo "some builds failed (build/logs/build.log); their tests fail below"
fi

run_one() {
  local name=$1
  local start=$SECONDS
  # a FAIL line or a simulator error counts even when the exit status is 0
  if make --no-print-directory "test-$name" >"build/logs/$name.log" 2>&1 &&
    ! grep -Eq '(^|[^A-Za-z])FAIL([^A-Za-z]|$)|%Error|%Fatal' "build/logs/$name.log"; then
    echo "PASS $name $((SECONDS - start))s"
  else
    echo "FAIL $name $((SECONDS - start))s"
  fi
}
export -f run_one

results=$(printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
echo "$results" | sort -k2

passed=0
failed=0
known_failed=0
while read -r verdict name _; do
  [ -z "${verdict:-}" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    case "$known" in *" $name "*) echo "note: known-issue test $name now passes" ;; esac
  elif [ "$verdict" = FAIL ]; then
    case "$known" in
      *" $name "*) known_failed=$((known_failed + 1)); echo "known issue: $name (doc/known_issues.rst)" ;;
      *) failed=$((failed + 1)); echo "---- $name (last lines of build/logs/$name.log)"; tail -n 20 "$logdir/$name.log" ;;
    esac
  fi
done <<<"$results"

if [ "${#tests[@]}" -eq 0 ]; then
  echo "no tests defined"
  exit 1
fi
echo "known-issue tests failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
