#!/usr/bin/env bash
# ============================================================================
# equiv_next.sh : prove a mutant's next-state logic equal to the original
# ============================================================================
# usage: dv/mutants/equiv_next.sh ID MODULE [SUBMODULE.v...] [PARAM=VALUE...]
#        dv/mutants/equiv_next.sh --fault NAME FILE LINE OLD NEW MODULE [SUBMODULE.v...]
#          [PARAM=VALUE...]
# The mutated module is compared with the original with every register cut
# into an input for its value and an output for its next value, so the miter
# holds no state. When the outputs and next values agree for every register
# value and input, the two modules agree from any common start, which is
# enough for a mutant that leaves the registers as they are. A mutant that
# changes the state encoding needs equiv.sh. The named submodule files are
# flattened into both copies, and the parameters set on both. --fault plants a fault that is
# not in the table, to show that the miter finds a real difference.
# Exit status: 0 equivalent, 1 not equivalent, 2 not decided or not built.
set -u
table=dv/mutants/mutants.tsv

if [ "${1:-}" = "--fault" ]; then
  [ $# -ge 7 ] || { echo "usage: $0 --fault NAME FILE LINE OLD NEW MODULE [FILE.v...] [PARAM=VALUE...]"; exit 2; }
  id=$2 file=$3 line=$4 old=$5 new=$6 module=$7
  shift 7
else
  [ $# -ge 2 ] || { echo "usage: $0 ID MODULE [FILE.v...] [PARAM=VALUE...]"; exit 2; }
  id=$1 module=$2
  shift 2
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo -e "$id\tnot in $table"; exit 2; }
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
fi
[ "$(basename "$file" .v)" = "$module" ] || { echo -e "$id\t$file does not hold $module"; exit 2; }

work=${MUTANT_WORK:-build/mutants}/next_$id
rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")

# Gate copy with its own module name
cp "$file" "$work/gate.v"
python3 dv/mutants/apply.py "$work/gate.v" "$line" "$old" "$new" ||
  { echo -e "$id\tline gone\t$file"; exit 2; }
sed -i -E "s/\\b$module\\b/${module}_gate/g" "$work/gate.v"

sources=""
params=""
for argument in "$@"; do
  case "$argument" in
    *=*) params+=" -G $argument" ;;
    *.v) sources+=" $argument" ;;
    *) echo -e "$id	unknown argument	$argument"; exit 2 ;;
  esac
done

# Configuration
{
  printf '[options]\nmode prove\ndepth 1\n\n'
  printf '[engines]\nsmtbmc bitwuzla\n\n'
  printf '[script]\n'
  printf 'read_slang -I .%s --top %s --top %s_gate' "$params" "$module" "$module"
  for source in $sources; do
    printf ' %s' "$(basename "$source")"
  done
  printf ' %s gate.v\n' "$(basename "$file")"
  printf 'proc\nmemory_map\nopt_clean\nasync2sync\ndffunmap\nexpose -evert-dff\n'
  printf 'miter -equiv -flatten -make_assert %s %s_gate miter\n' "$module" "$module"
  printf 'hierarchy -top miter\nopt -fast\n\n'
  printf '[files]\n%s/rtl/include/atq_defs.vh\n' "$PWD"
  for source in $sources "$file"; do
    printf '%s/%s\n' "$PWD" "$source"
  done
  printf 'gate.v %s/gate.v\n' "$work"
} > "$work/next.sby"

sby -f -d "$work/run" "$work/next.sby" > "$work/sby.log" 2>&1
time=$(sed -n 's/.*Elapsed process time.*(\([0-9][0-9]*\))$/\1/p' "$work/sby.log")
if grep -q 'DONE (PASS' "$work/sby.log"; then
  verdict=equivalent
  status=0
elif grep -q 'DONE (FAIL' "$work/sby.log"; then
  verdict="not equivalent"
  status=1
else
  verdict="not proved"
  status=2
fi
[ -n "$time" ] || { verdict="not proved"; status=2; }
echo -e "$id\t$verdict\t$module${params:+ ($params )}, processor ${time:-unknown} s ($work)"
exit $status
