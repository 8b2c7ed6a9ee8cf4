#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# usage: dv/mutants/run.sh [mutant id ...]   (default: every row of the table)
#        dv/mutants/run.sh --check             (find every row's line, no build)
# MUTANT_JOBS runs that many mutants side by side, MUTANT_TESTS keeps only
# the rows whose test matches the given extended regular expression.
# MUTANT_CCACHE names a compiler cache shared by every copy. A survivor
# passes only when equivalent.tsv names its proof or waived.tsv its argument.
set -u
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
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
  start=$(date +%s)
  ( cd "$copy" && timeout 1800 make --no-print-directory "${target[@]}" ) > "$copy.log" 2>&1
  status=$?

  # Wall and processor time of the copy, on stderr, which the results skip
  cpu=$(awk -v tick="$(getconf CLK_TCK)" '{ printf "%d", ($16 + $17) / tick }' /proc/$$/stat)
  echo "mutant $id: $(($(date +%s) - start)) s, $cpu s processor" >&2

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
  # Rows of the slowest tests first, so that the last copies are short
  mapfile -t ids < <(grep -v "^#" "$table" | tail -n +2 |
    awk -F'\t' -v re="$select" -v slow="${MUTANT_SLOW:-unit_twin_smoke unit_plane_smoke unit_rsv_smoke}" '
      BEGIN { n = split(slow, list, " "); for (k = 1; k <= n; k++) rank[list[k]] = k }
      $7 ~ re { print (($7 in rank) ? rank[$7] : n + 1) "\t" NR "\t" $1 }' |
    sort -t$'\t' -k1,1n -k2,2n | cut -f3)
fi
printf '%s\n' "${ids[@]}" | xargs -r -P "$jobs" -I{} "$0" --one {} | tee -a "$results"

# A survivor is proved equivalent when equivalent.tsv names its proof, and
# waived when waived.tsv holds its argument. The proofs run in their own
# targets, so a row is only looked up here.
listed() { [ -f "$1" ] && grep -q "^$2"$'\t' "$1"; }

killed=0
proved=0
waived_count=0
survived=0
other=0
while IFS=$'\t' read -r id verdict test; do
  case "$verdict" in
    killed)
      if listed "$equivalent" "$id" || listed "$waived" "$id"; then
        other=$((other + 1))
        echo "killed but listed as equivalent: $id ($test)"
      else
        killed=$((killed + 1))
      fi
      ;;
    survived)
      if listed "$equivalent" "$id"; then
        proved=$((proved + 1))
        echo "proved equivalent: $id, $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$equivalent")"
      elif listed "$waived" "$id"; then
        waived_count=$((waived_count + 1))
        echo "waived: $id, $(grep "^$id"$'\t' "$waived" | cut -f2)"
      else
        survived=$((survived + 1))
        echo "survived: $id ($test)"
      fi
      ;;
    *)
      other=$((other + 1))
      echo "$verdict: $id ($test)"
      ;;
  esac
done < "$results"

# At most two rows of the whole table are waived without a proof
waived_rows=0
[ -f "$waived" ] && waived_rows=$(grep -vc "^#" "$waived")
if [ "$waived_rows" -gt 2 ]; then
  echo "waived.tsv holds $waived_rows rows, more than two"
  other=$((other + 1))
fi

# Every proof that a row relies on is run by a target of its own
while IFS=$'\t' read -r id target command reason; do
  case "$target" in
    "make formal")
      grep -q "equiv_$id\b" formal/Makefile ||
        { echo "proof equiv_$id of $id is not in formal/Makefile"; other=$((other + 1)); } ;;
    "make mutant-equiv" | "make mutant-equiv-slow") ;;
    *) echo "proof of $id: unknown target $target"; other=$((other + 1)) ;;
  esac
done < <(grep -v "^#" "$equivalent" | tail -n +2)

# A row whose test no mutant target selects would never run
while IFS=$'\t' read -r id file line kind old_text new_text test; do
  case "$test" in
    unit_* | top8_*) ;;
    *) echo "row $id: test $test is run by no mutant target"; other=$((other + 1)) ;;
  esac
done < <(grep -v "^#" "$table" | tail -n +2)

echo "mutants: killed $killed, proved equivalent $proved, waived $waived_count, survived $survived, other $other"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
