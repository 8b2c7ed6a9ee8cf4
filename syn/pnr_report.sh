#!/bin/bash
# ============================================================================
# pnr_report.sh : one line of layout figures per run
# ============================================================================
# usage: syn/pnr_report.sh <build folder> <run>...
build=$1
shift

stages="1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn
3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized 3_5_place_dp 4_1_cts
5_1_grt 5_2_route 5_3_fillcell 6_1_fill 6_report atq_signoff"

# Value of a flow metric, the first of the given keys that the file holds
metric() {
  local file=$1
  shift
  for key in "$@"; do
    value=$(jq -r --arg key "$key" '.[$key] // empty' "$file" 2>/dev/null)
    if [ -n "$value" ]; then
      echo "$value"
      return
    fi
  done
}

# Worst slack of one corner and check in the sign-off report
slack() {
  awk -v corner="$2" -v check="$3" '$1 == corner && $2 == check { print $3 }' "$1" 2>/dev/null
}

# A run signed off under other constraints than the shipped SDC fails
root=$(cd "$(dirname "$0")/.." && pwd)
shipped=$(md5sum "$root/syn/atq.sdc" | cut -c1-8)

printf "%-14s %8s %10s %6s %9s %9s %9s %9s %5s %7s %7s %8s %7s %7s %s\n" run cells area_um2 util \
  setup_slow hold_slow setup_fast hold_fast drc routed no_delay sdc wall_h peak_gb result
status=0
for run in "$@"; do
  logs=$build/$run/logs/ihp-sg13g2/$run/base
  signoff=$build/$run/reports/ihp-sg13g2/$run/base/atq_signoff.rpt

  # A step that is running or was stopped has only its .tmp.log
  reached=none
  for stage in $stages; do
    if [ -s "$logs/$stage.log" ]; then
      reached=$stage
    elif [ -s "$logs/$stage.tmp.log" ]; then
      reached="$stage (not finished)"
    fi
  done

  final=$logs/6_report.json
  cells=$(metric "$final" finish__design__instance__count__stdcell)
  area=$(metric "$final" finish__design__instance__area__stdcell)
  util=$(metric "$final" finish__design__instance__utilization)
  drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
  routed=$(awk '$1 == "routed" { print $2 }' "$signoff" 2>/dev/null)
  setup_slow=$(slack "$signoff" slow setup)
  hold_slow=$(slack "$signoff" slow hold)
  setup_fast=$(slack "$signoff" fast setup)
  hold_fast=$(slack "$signoff" fast hold)
  missing=$(awk '$1 == "ports" && $4 == "missing_delays" { print $5 }' "$signoff" 2>/dev/null)
  sdc=$(awk '$1 == "sdc" { print substr($2, 1, 8) }' "$signoff" 2>/dev/null)
  wall=$(awk '$2 == "s" && $4 == "KB" { printf "%.2f", $1 / 3600 }' "$build/$run/time.txt" 2>/dev/null)
  peak=$(awk '$2 == "s" && $4 == "KB" { printf "%.1f", $3 / 1048576 }' "$build/$run/time.txt" 2>/dev/null)

  number='^-?[0-9]+(\.[0-9]+)?(e[-+]?[0-9]+)?$'
  complete=1
  for value in "$cells" "$area" "$util" "$drc" "$routed" "$setup_slow" "$hold_slow" \
    "$setup_fast" "$hold_fast" "$missing"; do
    [[ $value =~ $number ]] || complete=0
  done
  if [ $complete = 0 ]; then
    echo "$run: FAIL, incomplete, last stage $reached ($build/$run/flow.log)"
    status=1
    continue
  fi

  result=PASS
  if [ "$routed" != 1 ] || [ "$drc" != 0 ] || [ "$missing" != 0 ] || [ "$sdc" != "$shipped" ] || \
    awk -v a="$setup_slow" -v b="$hold_slow" -v c="$setup_fast" -v d="$hold_fast" \
      'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }'; then
    result=FAIL
    status=1
  fi
  printf "%-14s %8d %10.0f %6.3f %9.3f %9.3f %9.3f %9.3f %5d %7s %7d %8s %7s %7s %s\n" "$run" "$cells" \
    "$area" "$util" "$setup_slow" "$hold_slow" "$setup_fast" "$hold_fast" "$drc" \
    "$([ "$routed" = 1 ] && echo yes || echo no)" "$missing" "${sdc:-none}" "${wall:-none}" "${peak:-none}" \
    "$result"
done

# Macro hold slack after global routing and at sign-off, for runs with macros
for run in "$@"; do
  macro_report=$build/$run/reports/ihp-sg13g2/$run/base/atq_macro_hold.rpt
  if [ -s "$macro_report" ]; then
    sed "s/^macro /$run /" "$macro_report"
  fi
done
exit $status
