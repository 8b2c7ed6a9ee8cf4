#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# usage: dv/mutants/run.sh [mutant id ...]   (default: every row of the table)
#        dv/mutants/run.sh --check             (find every row's line, no build)
# MUTANT_JOBS runs that many mutants side by side, MUTANT_TESTS keeps only
# the rows whose test matches the given extended regular expression.
# MUTANT_CCACHE names a compiler cache shared by every copy.
set -u
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
known=dv/top/known_failures.txt
work=${MUTANT_WORK:-build/mutants}
results=${MUTANT_RESULTS:-$work/results.tsv}
jobs=${MUTANT_JOBS:-1}
select=${MUTANT_TESTS:-.}
ccache_dir=${MUTANT_CCACHE:-$work/ccache}

# Line lookup of every row, on scratch copies of the files
if [ "${1:-}" = "--check" ]; then
  scratch=$(mktemp -d)
  gone=0
  while IFS=$'\t' read -r id file line kind old new test; do
    cp "$file" "$scratch/file"
    if python3 dv/mutants/apply.py "$scratch/file" "$line" "$old" "$new"; then
      echo -e "$id\tfound\t$file"
    else
      echo -e "$id\tline gone\t$file"
      gone=$((gone + 1))
    fi
  done < <(grep -v "^#" "$table" | tail -n +2)
  rm -rf "$scratch"
  [ "$gone" -eq 0 ]
  exit
fi

# One mutant, one verdict line
if [ "${1:-}" = "--one" ]; then
  id=$2
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo -e "$id\tmissing\t-"; exit 0; }
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
  test=$(cut -f7 <<< "$row")
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv syn Makefile "$copy"/
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo -e "$id\tline gone\t$test"
    rm -rf "$copy"
    exit 0
  fi

  # The copy builds in its own folder but shares the compiler cache, so that
  # only the generated files that the mutant changes are compiled again.
  case "$test" in
    unit_*) target=(unit NAME="${test#unit_}") ;;
    top8_*) target=(test-top TOP_PORTS=8 TOP_TESTS="${test#top8_}") ;;
    *) echo -e "$id\tunknown test\t$test"; rm -rf "$copy"; exit 0 ;;
  esac

  target+=(BUILD=build JOBS=2 CCACHE_DIR="$ccache_dir")
  ( cd "$copy" && timeout 1800 make --no-print-directory "${target[@]}" ) > "$copy.log" 2>&1
  status=$?

  # Only a verdict of the test is a kill: a failed check, an assertion or the
  # cycle watchdog. A build error, a crash or a wall-clock time-out is none.
  simlog="$copy.log"
  case "$test" in
    top8_*) simlog="$copy/build/top8/${test#top8_}.1.log" ;;
  esac
  if [ $status -eq 124 ]; then
    verdict="timeout"
  elif [ -f "$simlog" ] && grep -q "TEST FAILED\|Assertion failed\|Verilog \$stop\|\$fatal" "$simlog"; then
    verdict="killed"
  elif [ -f "$simlog" ] && grep -q "^TEST PASSED" "$simlog"; then
    verdict="survived"
  elif grep -q "%Error\|No rule to make target\|(build" "$copy.log"; then
    verdict="build error"
  else
    verdict="no verdict"
  fi
  echo -e "$id\t$verdict\t$test"
  rm -rf "$copy"
  exit 0
fi

mkdir -p "$work"
: > "$results"
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep -v "^#" "$table" | tail -n +2 | awk -F'\t' -v re="$select" '$7 ~ re {print $1}')
fi
printf '%s\n' "${ids[@]}" | xargs -r -P "$jobs" -I{} "$0" --one {} | tee -a "$results"

# A survivor listed in waived.tsv is reported as waived, never as killed
killed=$(grep -c $'\tkilled' "$results")
survived=0
waived_count=0
known_count=0
while IFS=$'\t' read -r id verdict test; do
  [ "$verdict" = "survived" ] || continue
  if [ -f "$waived" ] && grep -q "^$id"$'\t' "$waived"; then
    waived_count=$((waived_count + 1))
    echo "waived: $id, $(grep "^$id"$'\t' "$waived" | cut -f2)"
  elif [ -f "$known" ] && grep -q "^mutant_$id[[:space:]]" "$known"; then
    known_count=$((known_count + 1))
    echo "known issue, not counted: survivor $id ($test)"
  else
    survived=$((survived + 1))
    echo "survived: $id ($test)"
  fi
done < "$results"
other=$(grep -vc $'\tkilled\|\tsurvived' "$results")
echo "mutants: killed $killed, survived $survived, waived $waived_count, known survivors $known_count, other $other"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
