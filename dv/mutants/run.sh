#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# usage: dv/mutants/run.sh [mutant id ...]   (default: every row of the table)
set -u
table=dv/mutants/mutants.tsv
work=build/mutants
results=${MUTANT_RESULTS:-$work/results.tsv}
mkdir -p "$work"
: > "$results"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep -v "^#" "$table" | tail -n +2 | cut -f1)
fi

for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id: no such row"; echo -e "$id\tmissing" >> "$results"; continue; }
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
  test=$(cut -f7 <<< "$row")
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv Makefile "$copy"/

  # Apply to the copy only, and only if the line still reads as drawn
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1].strip() != old:
    sys.exit(1)
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id: line gone"
    echo -e "$id\tline gone\t$test" >> "$results"
    continue
  fi

  case "$test" in
    unit_*) target=(unit NAME="${test#unit_}" BUILD=build) ;;
    top8_*) target=(test-top TOP_PORTS=8 TOP_TESTS="${test#top8_}" BUILD=build) ;;
    *) echo "$id: unknown test $test"; echo -e "$id\tunknown test\t$test" >> "$results"; continue ;;
  esac

  ( cd "$copy" && timeout 1200 make --no-print-directory "${target[@]}" ) > "$copy.log" 2>&1
  status=$?
  if grep -q "%Error" "$copy.log" && ! grep -q "TEST PASSED\|TEST FAILED\|Assertion failed\|\$fatal" "$copy.log"; then
    verdict="build error"
  elif [ $status -eq 124 ]; then
    verdict="timeout"
  elif [ $status -ne 0 ]; then
    verdict="killed"
  else
    verdict="survived"
  fi
  echo "$id: $verdict ($test)"
  echo -e "$id\t$verdict\t$test" >> "$results"
  rm -rf "$copy"
done

echo "killed $(grep -c $'\tkilled' "$results"), survived $(grep -c $'\tsurvived' "$results"), other $(grep -vc $'\tkilled\|\tsurvived' "$results")"
! grep -q $'\tsurvived\|\ttimeout\|\tmissing\|\tunknown' "$results"
