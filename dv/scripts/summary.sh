#!/usr/bin/env bash
# ============================================================================
# summary.sh : count verdicts of one test run
# ============================================================================
set -u
results="$1"
if [ ! -s "$results" ]; then
  echo "no test results in $results" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
passed=$(grep -c "^PASS " "$results")
failed=$(grep -c "^FAIL " "$results")
known=$(grep -c "^KNOWN " "$results")
grep "^KNOWN " "$results" | sed 's/^/known issue, not counted: /'
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
