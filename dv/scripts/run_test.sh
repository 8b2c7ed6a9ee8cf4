#!/usr/bin/env bash
# ============================================================================
# run_test.sh : run one simulation and record its verdict
# ============================================================================
# usage: run_test.sh <results file> <test name> <log file> <command...>
set -u
results="$1"
name="$2"
log="$3"
shift 3

mkdir -p "$(dirname "$results")" "$(dirname "$log")"
start=$(date +%s)
timeout "${TEST_TIMEOUT:-900}" "$@" > "$log" 2>&1
status=$?

# Processor time of the simulation, from the child times of this shell
wall=$(($(date +%s) - start))
cpu=$(awk -v tick="$(getconf CLK_TCK)" '{ printf "%d", ($16 + $17) / tick }' /proc/$$/stat)

known=""
if [ -f dv/top/known_failures.txt ] && grep -q "^${name}[[:space:]]" dv/top/known_failures.txt; then
  known="yes"
fi

if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
  verdict="PASS"
elif [ -n "$known" ]; then
  verdict="KNOWN"
else
  verdict="FAIL"
fi
echo "$verdict $name" >> "$results"
echo "$verdict $name ($log, ${wall} s, ${cpu} s processor)"
grep "^MEASURE" "$log" || true
[ "$verdict" != "FAIL" ]
