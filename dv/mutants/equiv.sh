#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a surviving mutant equivalent with eqy
# ============================================================================
# usage: dv/mutants/equiv.sh ID MODULE NET...
# The mutated module of the table row ID is compared with the original. Each
# NET pattern names state that the mutant encodes differently, so eqy leaves
# it unmatched and proves the partition around it with PDR. k-induction is
# not enough there, because an unused state encoding can hold the two
# copies apart for any number of cycles.
set -u
id=$1
module=$2
shift 2
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}/equiv_$id

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id: not in $table"; exit 1; }
file=$(cut -f2 <<< "$row")
line=$(cut -f3 <<< "$row")
old=$(cut -f5 <<< "$row")
new=$(cut -f6 <<< "$row")

rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gate.v"
python3 dv/mutants/apply.py "$work/gate.v" "$line" "$old" "$new" || { echo "$id: line gone"; exit 1; }

# Configuration
{
  for side in gold gate; do
    source_file=$PWD/$file
    [ "$side" = gate ] && source_file=$work/gate.v
    printf '[%s]\nread -sv -I %s/rtl/include %s\nprep -top %s\nmemory_map\nopt_clean\n\n' \
      "$side" "$PWD" "$source_file" "$module"
  done
  printf '[match *]\n'
  for net in "$@"; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net"; done
  printf '\n[strategy sat]\nuse sat\ndepth 8\n\n'
  printf '[strategy pdr]\nuse sby\ndepth 8\nengine abc pdr\n'
} > "$work/$id.eqy"

eqy -f -j "${EQY_JOBS:-2}" -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo -e "$id\tequivalent\t$module"
else
  echo -e "$id\tnot proved\t$module (see $work/eqy.log)"
  exit 1
fi
