#!/bin/bash
# ============================================================================
# report.sh : one line of synthesis figures per run
# ============================================================================
# usage: syn/report.sh [-p] <build folder> <run>...
# -p also lists the failing paths of the buffered estimate of each run.
paths=0
if [ "$1" = "-p" ]; then
  paths=1
  shift
fi
build=$1
shift

# Slack of the first endpoint after a "==== <section>" title
slack() {
  awk -v section="$2" '
    $0 == "==== " section { found = 1; next }
    found && /\((VIOLATED|MET)\)/ { print $(NF - 1); exit }
  ' "$1"
}

# Start, end, logic depth (buffers left out) and slack of each failing path
failing_paths() {
  awk '
    /^==== (buffered|assembled)/ { found = 1 }
    !found { next }
    /^Startpoint:/ { start = $2; depth = 0 }
    /^Endpoint:/ { end = $2 }
    /^ +[0-9]+ +[-0-9.]+ +[-0-9.]+ [v^] .*\((sg13g2|RM_IHPSG13)/ {
      if ($0 !~ /sg13g2_buf_/) depth++
    }
    /slack \(VIOLATED\)/ { printf "  %-9s %5d  %s -> %s\n", $1, depth, start, end }
  ' "$1"
}

printf "%-14s %8s %8s %7s %12s %9s %9s %7s %7s %7s\n" \
  run cells flops macros area_um2 wns_fp_ns wns_est_ns wall_s cpu_s peak_gb
status=0
for run in "$@"; do
  reports=$build/$run/reports/ihp-sg13g2/$run/base
  stat=$reports/synth_stat.txt
  timing=$reports/atq_timing.rpt
  assembled=$reports/atq_assembled.rpt
  if [ ! -s "$stat" ]; then
    echo "$run: report missing in $reports"
    status=1
    continue
  fi

  # A run with kept modules ends its report with the totals of the design
  # hierarchy, which are read instead of the first module's own counts.
  totals=$(awk '/^=== design hierarchy ===/ { found = 1 } found' "$stat")
  if [ -z "$totals" ]; then
    totals=$(cat "$stat")
  fi
  cells=$(awk '$NF == "cells" { print $1; exit }' <<<"$totals")
  flops=$(awk '$NF ~ /^sg13g2_s?df/ { sum += $1 } END { print sum + 0 }' <<<"$totals")
  macros=$(awk '$NF ~ /^RM_IHPSG13/ { sum += $1 } END { print sum + 0 }' <<<"$totals")
  area=$(awk -F': ' '/Chip area for (top )?module/ { printf "%.0f", $2; exit }' <<<"$totals")
  # A run without a timing report has no slack, which fails the report. A
  # whole-switch run of syn/unit_timing.sh has the assembled slack alone.
  wns_fp=missing
  wns_est=missing
  if [ -s "$timing" ]; then
    wns_fp=$(slack "$timing" floorplan)
    wns_est=$(slack "$timing" buffered)
  elif [ -s "$assembled" ]; then
    wns_fp=none
    wns_est=$(slack "$assembled" assembled)
    timing=$assembled
  else
    status=1
  fi
  read -r seconds kilobytes cpu < <(awk '{ print $1, $3, ($5 == "" ? "n/a" : $5 + $6) }' \
    "$build/$run/time.txt" 2>/dev/null)

  number='^-?[0-9]+(\.[0-9]+)?$'
  values=("$cells" "$area" "$seconds" "$kilobytes")
  if [ -s "$timing" ]; then
    values+=("$wns_est")
    [ "$wns_fp" = none ] || values+=("$wns_fp")
  fi
  for value in "${values[@]}"; do
    if ! [[ $value =~ $number ]]; then
      echo "$run: unparsed report in $build/$run"
      status=1
      continue 2
    fi
  done

  if [ -s "$timing" ]; then
    [ "$wns_fp" = none ] && wns_fp=- || wns_fp=$(printf "%.2f" "$wns_fp")
    wns_est=$(printf "%.2f" "$wns_est")
  fi
  printf "%-14s %8d %8d %7d %12d %9s %9s %7.0f %7s %7.1f\n" "$run" "$cells" "$flops" \
    "$macros" "$area" "$wns_fp" "$wns_est" "$seconds" "$cpu" "$(echo "$kilobytes / 1048576" | bc -l)"
  if [ $paths = 1 ] && [ -s "$timing" ]; then
    failing_paths "$timing"
  fi
done
exit $status
