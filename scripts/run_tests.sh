#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : Run unit and top-level tests and summarize
# =============================================================================
# Usage: scripts/run_tests.sh TARGET...   (make targets such as unit-rx top-align)
# A target that prints neither PASS nor FAIL counts as failed. Targets listed
# in dv/tests/known_failures.txt are reported but do not fail the run.
# TEST_LOGS names the logs (globs allowed) whose METRIC lines are collected
# into BUILD/metrics.txt, by default BUILD/top/*.log.

set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-$(nproc)}
KNOWN=dv/tests/known_failures.txt
LOG=$BUILD/test.log
mkdir -p "$BUILD"

# Build and run, keep going past failures. Under a calling make the job
# server of the caller is shared, else JOBS jobs run.
jobs=(-j"$JOBS")
[[ " ${MAKEFLAGS:-} " == *" -j"* ]] && jobs=()
make -k "${jobs[@]}" --no-print-directory BUILD="$BUILD" "$@" > "$LOG" 2>&1

passed=0
failed=0
known=0
for target in "$@"; do
  if grep -qx "PASS $target" "$LOG"; then
    passed=$((passed + 1))
    if [ -f "$KNOWN" ] && grep -q "^$target " "$KNOWN"; then
      echo "NOTE $target passes but is listed in $KNOWN"
    fi
  elif [ -f "$KNOWN" ] && grep -q "^$target " "$KNOWN"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $target: $(grep "^$target " "$KNOWN" | cut -d' ' -f2-)"
  else
    failed=$((failed + 1))
    echo "FAIL $target"
  fi
done

# shellcheck disable=SC2086
grep -h '^METRIC' ${TEST_LOGS:-$BUILD/top/*.log} 2>/dev/null | sort -u > "$BUILD/metrics.txt" || true
cat "$BUILD/metrics.txt"
grep -E '^(PASS|FAIL) ' "$LOG" | sort
echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
