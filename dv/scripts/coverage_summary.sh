#!/usr/bin/env bash
# ============================================================================
# coverage_summary.sh : coverage per RTL unit from an lcov file
# ============================================================================
# usage: coverage_summary.sh <merged.info> <merged.dat> <required percent>
set -u
info="$1"
data="$2"
limit="$3"

for file in "$info" "$data"; do
  if [ ! -s "$file" ]; then
    echo "coverage: $file missing or empty"
    exit 1
  fi
done
status=0

# Lines are the DA records and branches the BRDA records (if, else, case
# and block points) of files under rtl/, grouped by unit folder.
awk -v limit="$limit" '
  /^SF:/ {
    unit = ""
    path = substr($0, 4)
    if (match(path, /(^|\/)rtl\/[^\/]+\//)) {
      unit = substr(path, RSTART, RLENGTH)
      sub(/^\//, "", unit)
      sub(/^rtl\//, "", unit)
      sub(/\/$/, "", unit)
      units[unit] = 1
    }
    next
  }
  unit == "" { next }
  /^DA:/ {
    split(substr($0, 4), f, ",")
    lines[unit]++
    if (f[2] > 0) lines_hit[unit]++
    next
  }
  /^BRDA:/ {
    n = split(substr($0, 6), f, ",")
    branches[unit]++
    if (f[n] > 0) branches_hit[unit]++
    next
  }
  function pct(hit, all) { return all ? 100.0 * hit / all : 0.0 }
  END {
    count = 0
    for (u in units) {
      for (k = ++count; k > 1 && names[k - 1] > u; k--) names[k] = names[k - 1]
      names[k] = u
    }
    if (count == 0) { print "coverage: no RTL file in the data"; exit 1 }
    printf "%-8s %20s %20s\n", "unit", "lines", "branches"
    for (k = 1; k <= count; k++) {
      u = names[k]
      printf "%-8s %6d/%-6d %5.1f%% %6d/%-6d %5.1f%%\n", u, lines_hit[u], lines[u],
             pct(lines_hit[u], lines[u]), branches_hit[u], branches[u],
             pct(branches_hit[u], branches[u])
      total_lines += lines[u]; total_lines_hit += lines_hit[u]
      total_branches += branches[u]; total_branches_hit += branches_hit[u]
    }
    line_pct = pct(total_lines_hit, total_lines)
    branch_pct = pct(total_branches_hit, total_branches)
    printf "%-8s %6d/%-6d %5.1f%% %6d/%-6d %5.1f%%\n", "total", total_lines_hit, total_lines,
           line_pct, total_branches_hit, total_branches, branch_pct
    if (line_pct < limit || branch_pct < limit) {
      printf "FAIL coverage below %d percent\n", limit
      exit 1
    }
    printf "PASS coverage at or above %d percent\n", limit
  }
' "$info" || status=1

# User cover points of the test plan, summed over instances by name. A
# point's fields are separated by \001, and each key from its value by \002.
awk '
  /^C / {
    line = $0
    count = line
    sub(/.* /, "", count)
    sub(/^C \047/, "", line)
    sub(/\047 [0-9]+$/, "", line)
    n = split(line, fields, "\001")
    type = ""; name = ""
    for (k = 1; k <= n; k++) {
      split(fields[k], pair, "\002")
      if (pair[1] == "t") type = pair[2]
      if (pair[1] == "o") name = pair[2]
    }
    if (type != "user" || name == "") next
    if (!(name in hits)) total++
    hits[name] += count
  }
  END {
    if (total == 0) { print "coverage: no cover points in the data"; exit 1 }
    for (name in hits) if (hits[name] > 0) hit++; else missed = missed " " name
    printf "cover points %d/%d\n", hit, total
    if (hit < total) { printf "FAIL cover points never hit:%s\n", missed; exit 1 }
  }
' "$data" || status=1
exit $status
