#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a surviving mutant equivalent with eqy
# ============================================================================
# usage: dv/mutants/equiv.sh ID MODULE NET... [+NET...]
#        dv/mutants/equiv.sh --fault NAME FILE LINE OLD NEW MODULE NET... [+NET...]
# The mutated module of the table row ID is compared with the original. Each
# NET pattern names state that the mutant encodes differently, so eqy leaves
# it unmatched and proves the partition around it with PDR. k-induction is
# not enough there, because an unused state encoding can hold the two
# copies apart for any number of cycles. A +NET pattern names a matched net
# whose driving logic is added to every partition that reads it, for an
# output whose equivalence rests on state behind another output. --fault
# plants a fault that is not in the table, to show that the same options
# find a real difference.
# Exit status: 0 equivalent, 1 not equivalent, 2 not decided or not built.
set -u
table=dv/mutants/mutants.tsv
if [ "${1:-}" = "--fault" ]; then
  [ $# -ge 7 ] || { echo "usage: $0 --fault NAME FILE LINE OLD NEW MODULE NET..."; exit 2; }
  id=$2 file=$3 line=$4 old=$5 new=$6 module=$7
  shift 7
else
  [ $# -ge 2 ] || { echo "usage: $0 ID MODULE NET..."; exit 2; }
  id=$1
  module=$2
  shift 2
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id: not in $table"; exit 2; }
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
fi
work=${MUTANT_WORK:-build/mutants}/equiv_$id

rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")
cp "$file" "$work/gate.v"
python3 dv/mutants/apply.py "$work/gate.v" "$line" "$old" "$new" || { echo "$id: line gone"; exit 2; }

# Submodules as black boxes
library=$(find "$PWD/rtl" -name '*.v' ! -path "$PWD/$file" | sort | tr '\n' ' ')
read_sources() {
  printf 'read -sv -I %s/rtl/include %s\n' "$PWD" "$1"
  printf 'read -sv -lib -I %s/rtl/include %s\n' "$PWD" "$library"
  printf 'prep -top %s\n' "$module"
}

# A black box with parameters gets a derived name such as
# $paramod\atq_csr_cnt\N_PORTS=s32'00..., and eqy splits its name table with
# shell rules, so the quote stops it and a backslash is lost. Every derived
# box is renamed, and its cells retyped, to a plain name before eqy reads it.
{
  read_sources "$PWD/$file"
  printf 'tee -q -o %s/boxes.txt select -list =A:blackbox\n' "$work"
} > "$work/boxes.ys"
yosys -q "$work/boxes.ys" > "$work/boxes.log" 2>&1 || { echo "$id: $work/boxes.log"; exit 2; }

renames=""
count=0
while read -r box; do
  case "$box" in '$paramod'*) ;; *) continue ;; esac
  case "$box" in */*) continue ;; esac
  count=$((count + 1))
  base=$(sed -E 's/^[$]paramod([$][0-9a-f]+)?\\([^\\]+).*/\2/' <<< "$box")
  plain="box${count}_$base"
  renames+="rename $box $plain"$'\n'"chtype -map $box $plain"$'\n'
done < "$work/boxes.txt"

# Configuration
{
  for side in gold gate; do
    source_file=$PWD/$file
    [ "$side" = gate ] && source_file=$work/gate.v
    printf '[%s]\n' "$side"
    read_sources "$source_file"
    printf '%s' "$renames"
    printf 'memory_map\nopt_clean\n\n'
  done
  printf '[match *]\n'
  for net in "$@"; do
    case "$net" in +*) ;; *) printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net" ;; esac
  done
  printf '\n[partition *]\n'
  for net in "$@"; do
    case "$net" in +*) printf 'amend %s\n' "${net#+}" ;; esac
  done

  # The sat strategy is left out. It constrains every $any* cell to a defined
  # value, which no model satisfies once the gate registers are $anyinit, so
  # it passed partitions that were not equivalent.
  printf '\n[strategy pdr]\nuse sby\ndepth 8\nengine abc pdr\n'
} > "$work/$id.eqy"

eqy -f -j "${EQY_JOBS:-2}" -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo -e "$id\tequivalent\t$module"
elif grep -q 'DONE (FAIL' "$work/eqy.log" &&
  grep -rqs 'returned FAIL' "$work/run/strategies"; then
  echo -e "$id\tnot equivalent\t$module (see $work/eqy.log)"
  exit 1
else
  echo -e "$id\tnot proved\t$module (see $work/eqy.log)"
  exit 2
fi
