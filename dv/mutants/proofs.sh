#!/usr/bin/env bash
# ============================================================================
# proofs.sh : run the equivalence proofs of one make target
# ============================================================================
# usage: dv/mutants/proofs.sh TARGET
# Runs the command of every row of equivalent.tsv whose target is TARGET and
# prints one verdict line with its wall time. Any failed proof fails.
set -u
target=$1
table=dv/mutants/equivalent.tsv

failed=0
count=0
while IFS=$'\t' read -r id row_target command reason; do
  [ "$row_target" = "$target" ] || continue
  count=$((count + 1))
  start=$(date +%s)
  if eval "$command"; then
    verdict=PASS
  else
    verdict=FAIL
    failed=1
  fi
  echo "$verdict equiv_$id ($(($(date +%s) - start)) s wall)"
done < <(grep -v '^#' "$table" | tail -n +2)
[ "$count" -gt 0 ] || { echo "no proof of $table runs in $target"; exit 1; }
[ "$failed" -eq 0 ]
