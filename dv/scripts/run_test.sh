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
list=dv/top/known_failures.txt

mkdir -p "$(dirname "$results")" "$(dirname "$log")"
start=$(date +%s)
timeout "${TEST_TIMEOUT:-900}" "$@" > "$log" 2>&1
status=$?

# Processor time of the simulation, from the child times of this shell
wall=$(($(date +%s) - start))
cpu=$(awk -v tick="$(getconf CLK_TCK)" '{ printf "%d", ($16 + $17) / tick }' /proc/$$/stat)

# Patterns of a listed test, one per indented line below its entry
listed=""
patterns=""
if [ -f "$list" ] && grep -q "^${name}[[:space:]]" "$list"; then
  listed="yes"
  patterns=$(awk -v name="$name" '
    /^#/ || !NF { next }
    /^[^[:space:]]/ { entry = ($1 == name); next }
    entry { sub(/^[[:space:]]+/, ""); print }' "$list")
fi

# A listed test is KNOWN only when it ran to its own verdict and every
# failure line of its log matches one of its patterns, each of which
# matches a line. Without the coverage build, the testbench ends a failed
# test with $fatal, whose three lines right after the verdict line and
# exit status 1 belong to that verdict. A time-out, a crash or any other
# exit fails.
known_failure() {
  local failures line pattern
  [ -n "$patterns" ] || { echo "$name: listed with no pattern"; return 1; }
  failures=$(grep -E 'ERROR|FAIL|%Error|%Fatal|Assertion failed|Aborting' "$log")
  if ! grep -q "^TEST FAILED" "$log"; then
    echo "$name: no verdict line, exit status $status"
    return 1
  fi
  if [ $status -eq 1 ]; then
    if ! printf '%s\n' "$failures" | tail -4 | awk '
        NR == 1 && /^TEST FAILED/ { n++ }
        NR == 2 && /^\[[0-9]+\] %Fatal: / { n++ }
        NR == 3 && /^%Error: .*: Verilog \$stop$/ { n++ }
        NR == 4 && /^Aborting\.\.\.$/ { n++ }
        END { exit n != 4 }'; then
      echo "$name: exit status 1 not at the verdict"
      return 1
    fi
    failures=$(printf '%s\n' "$failures" | head -n -3)
  elif [ $status -ne 0 ]; then
    echo "$name: exit status $status"
    return 1
  fi
  while IFS= read -r line; do
    if ! grep -qE -f <(printf '%s\n' "$patterns") <<< "$line"; then
      echo "$name: not a listed failure: $line"
      return 1
    fi
  done <<< "$failures"
  while IFS= read -r pattern; do
    if ! printf '%s\n' "$failures" | grep -qE -e "$pattern"; then
      echo "$name: listed failure not seen: $pattern"
      return 1
    fi
  done <<< "$patterns"
}

if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
  verdict="PASS"
elif [ -n "$listed" ] && known_failure; then
  verdict="KNOWN"
else
  verdict="FAIL"
fi
echo "$verdict $name" >> "$results"
echo "$verdict $name ($log, ${wall} s, ${cpu} s processor)"
grep "^MEASURE" "$log" || true
[ "$verdict" != "FAIL" ]
