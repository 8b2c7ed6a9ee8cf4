#!/usr/bin/env bash
# ============================================================================
# formal_verdicts.sh : record the verdict of every SymbiYosys proof
# ============================================================================
# usage: formal_verdicts.sh <results file> <log file> <command...>
set -u
results="$1"
log="$2"
shift 2

mkdir -p "$(dirname "$results")" "$(dirname "$log")"
start=$(date +%s)
"$@" > "$log" 2>&1
status=$?
cat "$log"

# Proofs named in formal/Makefile
proofs=$(make --no-print-directory -pq -C formal formal 2>/dev/null |
  awk '/^PROOFS :?= / { sub(/^PROOFS :?= /, ""); print; exit }')
if [ -z "$proofs" ]; then
  echo "formal: no proof list in formal/Makefile"
  echo "FAIL formal/proofs" >> "$results"
  exit 1
fi

# A proof without a PASS line fails, and so does a failed make with none
failed=0
for proof in $proofs; do
  verdict=$(awk -v proof="$proof" '($1 == "PASS" || $1 == "FAIL") && $2 == proof { print $1; exit }' "$log")
  if [ -z "$verdict" ]; then
    echo "formal: no verdict for $proof"
    verdict=FAIL
  fi
  if [ "$verdict" = FAIL ] && [ -f dv/top/known_failures.txt ] &&
     grep -q "^formal/${proof}[[:space:]]" dv/top/known_failures.txt; then
    verdict=KNOWN
  fi
  [ "$verdict" = FAIL ] && failed=1
  echo "$verdict formal/$proof" >> "$results"
done
if [ $status -ne 0 ] && [ $failed -eq 0 ] && ! grep -q "^KNOWN formal/" "$results"; then
  echo "formal: make formal failed with every proof passed"
  echo "FAIL formal/make" >> "$results"
  failed=1
fi
echo "formal: $(($(date +%s) - start)) s"
exit $failed
