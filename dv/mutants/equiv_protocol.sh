#!/usr/bin/env bash
# ============================================================================
# equiv_protocol.sh : prove an element mutant equivalent under the link rules
# ============================================================================
# usage: dv/mutants/equiv_protocol.sh ID
#        dv/mutants/equiv_protocol.sh --fault NAME FILE LINE OLD NEW
# The mutated copy of atq_se, atq_se_queue or atq_se_arb is set against the
# original in dv/mutants/atq_se_miter.sv, for an inner and a last-stage
# element. The only input rule is the upstream credit rule, and the miter
# asserts that every port of the element and of its queues stays equal.
# k-induction must close both proofs. --fault plants a fault that is not in
# the table, to show that the miter finds a real difference.
# Exit status: 0 equivalent, 1 not equivalent, 2 not decided or not built.
set -u
table=dv/mutants/mutants.tsv

if [ "${1:-}" = "--fault" ]; then
  [ $# -eq 6 ] || { echo "usage: $0 --fault NAME FILE LINE OLD NEW"; exit 2; }
  id=$2 file=$3 line=$4 old=$5 new=$6
else
  [ $# -eq 1 ] || { echo "usage: $0 ID"; exit 2; }
  id=$1
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo -e "$id\tnot in $table"; exit 2; }
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
fi

element=(rtl/fabric/atq_se.v rtl/fabric/atq_se_queue.v rtl/fabric/atq_se_arb.v)
case " ${element[*]} " in
  *" $file "*) ;;
  *) echo -e "$id\tnot a switch element file\t$file"; exit 2 ;;
esac

work=${MUTANT_WORK:-build/mutants}/protocol_$id
rm -rf "$work"
mkdir -p "$work/gate"
work=$(realpath "$work")

# Gate copy with its own module names
for source in "${element[@]}"; do
  cp "$source" "$work/gate/$(basename "$source")"
done
python3 dv/mutants/apply.py "$work/gate/$(basename "$file")" "$line" "$old" "$new" ||
  { echo -e "$id\tline gone\t$file"; exit 2; }
for source in "${element[@]}"; do
  sed -i -E 's/\b(atq_se|atq_se_queue|atq_se_arb)\b/\1_gate/g' "$work/gate/$(basename "$source")"
done

# One proof per stage kind, and a search from reset for each
depth=${MITER_DEPTH:-2}
bmc_depth=${MITER_BMC_DEPTH:-25}
{
  printf '[tasks]\n'
  for kind in inner last; do
    printf 'prove_%s prove %s\nbmc_%s bmc %s\n' "$kind" "$kind" "$kind" "$kind"
  done
  printf '\n[options]\n'
  printf 'prove: mode prove\nprove: depth %s\nbmc: mode bmc\nbmc: depth %s\n\n' "$depth" "$bmc_depth"
  printf '[engines]\nsmtbmc bitwuzla\n\n'
  printf '[script]\n'
  for kind in inner last; do
    last=0
    [ "$kind" = last ] && last=1
    for mode in prove bmc; do
      invariants=1
      [ "$mode" = bmc ] && invariants=0
      printf '%s_%s: read_slang -I . -G LAST=%s -G INVARIANTS=%s --top atq_se_miter' \
        "$mode" "$kind" "$last" "$invariants"
      printf ' atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v'
      printf ' gate/atq_se_queue.v gate/atq_se_arb.v gate/atq_se.v atq_se_miter.sv\n'
    done
  done
  printf 'prep -top atq_se_miter\nflatten\nopt_clean\nmemory_map\nopt -fast\nsetundef -anyseq\n\n'
  printf '[files]\n'
  for source in rtl/include/atq_defs.vh rtl/common/atq_secded_enc.v rtl/common/atq_secded_dec.v \
    rtl/common/atq_slot.v "${element[@]}" dv/mutants/atq_se_miter.sv; do
    printf '%s\n' "$PWD/$source"
  done
  for source in "${element[@]}"; do
    printf 'gate/%s %s/gate/%s\n' "$(basename "$source")" "$work" "$(basename "$source")"
  done
} > "$work/miter.sby"

# A proof that does not close is followed by the search from reset, which
# tells a difference from an induction that needs more invariants. The
# search leaves out the invariants, so that it stops only where an output
# differs.
run_task() {
  sby -f -d "$work/$1" "$work/miter.sby" "$1" > "$work/$1.log" 2>&1
  time=$(sed -n 's/.*Elapsed process time.*(\([0-9][0-9]*\))$/\1/p' "$work/$1.log")
  total=$((total + ${time:-0}))
  [ -n "$time" ] || timed=0
}

status=0
summary=""
total=0
timed=1
for kind in inner last; do
  run_task "prove_$kind"
  if grep -q 'DONE (PASS' "$work/prove_$kind.log"; then
    result="equivalent, k-induction depth $depth"
  else
    run_task "bmc_$kind"
    step=$(sed -n 's/.*failed assertion atq_se_miter\.a_\(element\|queue\)_.* step \([0-9][0-9]*\)$/\2/p' \
      "$work/bmc_$kind.log" | head -1)
    if grep -q 'DONE (FAIL' "$work/bmc_$kind.log" && [ -n "$step" ]; then
      result="not equivalent, outputs differ at cycle $step"
      status=1
    else
      result="not decided"
      [ $status -eq 0 ] && status=2
    fi
  fi
  summary+="$kind $result; "
done
[ $timed -eq 1 ] || status=2
case $status in
  0) verdict=equivalent ;;
  1) verdict="not equivalent" ;;
  *) verdict="not proved" ;;
esac
echo -e "$id\t$verdict\t${summary%; }, processor $total s ($work)"
exit $status
