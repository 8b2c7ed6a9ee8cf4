#!/bin/bash
# ============================================================================
# report.sh : one line of synthesis figures per run
# ============================================================================
# usage: syn/report.sh <build folder> <run>...
# A run fails on a missing or unparsed report and on a negative estimated
# slack, and the failing paths of a failing run are listed below its line.
build=$1
shift

# Slack of the first endpoint of a "==== <section>" report section, from a
# line of either report format, or "none" where the section has no path
slack() {
  awk -v section="$2" '
    $0 == "==== " section { found = 1; next }
    found && /^====/ { exit }
    found && /No paths found/ { print "none"; exit }
    found && /\((VIOLATED|MET)\)/ { print ($(NF - 1) == "slack" ? $1 : $(NF - 1)); exit }
  ' "$1"
}

# Slack, logic depth (buffers left out), start, end and the unit models
# passed of each failing path of a section
failing_paths() {
  awk -v section="$2" -v prefix="$3" '
    $0 == "==== " section { found = 1; next }
    found && /^====/ { exit }
    !found { next }
    /^Startpoint:/ { start = $2; depth = 0; units = "" }
    /^Endpoint:/ { end = $2 }
    /^ +[0-9]+ +[-0-9.]+ +[-0-9.]+ [v^] .*\((sg13g2|RM_IHPSG13)/ {
      if ($0 !~ /sg13g2_buf_/) depth++
    }
    /^ +[0-9]* *[-0-9.]+ +[-0-9.]+ [v^] .*\(atq_[^)]*\)$/ {
      unit = $NF
      gsub(/[()]/, "", unit)
      if (index(units " ", " " unit " ") == 0) units = units " " unit
    }
    /slack \(VIOLATED\)/ {
      printf "  %-9s %5d  %s%s -> %s%s\n", $1, depth, prefix, start, end, (units == "" ? "" : "  [" substr(units, 2) "]")
    }
  ' "$1"
}

# Lower of two slacks, either of which may be "none"
lower() {
  if [ "$1" = none ]; then
    echo "$2"
  elif [ "$2" = none ] || awk -v a="$1" -v b="$2" 'BEGIN { exit !(a <= b) }'; then
    echo "$1"
  else
    echo "$2"
  fi
}

number='^-?[0-9]+(\.[0-9]+)?$'
printf "%-14s %8s %8s %7s %12s %9s %9s %7s %7s %7s\n" \
  run cells flops macros area_um2 wns_fp_ns wns_est_ns wall_s cpu_s peak_gb
status=0
for run in "$@"; do
  dir=$build/$run
  reports=$dir/reports/ihp-sg13g2/$run/base
  objects=$dir/objects/ihp-sg13g2/$run/base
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
  read -r seconds kilobytes cpu < <(awk '{ print $1, $3, ($5 == "" ? "n/a" : $5 + $6) }' \
    "$dir/time.txt" 2>/dev/null)

  # A whole-switch run of syn/unit_timing.sh is timed from its unit models.
  # Its slack is the lower of the assembled top level and the paths inside
  # every unit, which the models leave out: the worst path between
  # registers of each unit run, and the paths between the modules of a unit
  # timed from its own modules.
  whole=0
  inside=none
  inside_unit=
  if [ -s "$timing" ]; then
    wns_fp=$(slack "$timing" floorplan)
    wns_est=$(slack "$timing" buffered)
  elif [ -s "$assembled" ]; then
    whole=1
    wns_fp=-
    wns_est=$(slack "$assembled" assembled)
    models=$(cat "$objects"/atq_units*.txt 2>/dev/null | awk '{ print $2 }' | sort -u)
    if [ -z "$models" ]; then
      echo "$run: unit list missing in $objects"
      status=1
      continue
    fi
    for model in $models; do
      if [ -s "$reports/atq_unit_${model}_ports.rpt" ]; then
        value=$(slack "$reports/atq_unit_${model}_ports.rpt" "register to register")
      elif grep -q '^==== internal' "$reports/atq_unit_$model.rpt" 2>/dev/null; then
        value=$(slack "$reports/atq_unit_$model.rpt" internal)
      else
        value=missing
      fi
      if [ "$value" != none ] && ! [[ $value =~ $number ]]; then
        echo "$run: unparsed report of unit $model in $reports"
        status=1
        continue 2
      fi
      [ "$(lower "$inside" "$value")" = "$inside" ] || inside_unit=$model
      inside=$(lower "$inside" "$value")
    done
    [ "$inside" = none ] || wns_est=$(lower "$wns_est" "$inside")

    # The unit timing adds its own time, and the peak of its largest run
    if [ -s "$dir/units_time.txt" ]; then
      read -r seconds kilobytes cpu < <(awk -v s="$seconds" -v k="$kilobytes" -v c="$cpu" \
        '{ print s + $1, (k > $3 ? k : $3), c + $5 + $6 }' "$dir/units_time.txt")
    fi
  else
    echo "$run: timing report missing in $reports"
    status=1
    continue
  fi

  values=("$cells" "$area" "$seconds" "$kilobytes" "$wns_est")
  [ $whole = 1 ] || values+=("$wns_fp")
  for value in "${values[@]}"; do
    if ! [[ $value =~ $number ]]; then
      echo "$run: unparsed report in $dir"
      status=1
      continue 2
    fi
  done

  [ $whole = 1 ] || wns_fp=$(printf "%.2f" "$wns_fp")
  printf "%-14s %8d %8d %7d %12d %9s %9.2f %7.0f %7s %7.1f\n" "$run" "$cells" "$flops" \
    "$macros" "$area" "$wns_fp" "$wns_est" "$seconds" "$cpu" "$(echo "$kilobytes / 1048576" | bc -l)"
  if [ $whole = 1 ]; then
    [ "$inside" = none ] || inside=$(printf "%.2f" "$inside")
    printf "  assembled %.2f ns, inside the units %s ns%s\n" "$(slack "$assembled" assembled)" \
      "$inside" "${inside_unit:+ ($inside_unit)}"
  fi

  # A negative slack fails the run
  if awk -v slack="$wns_est" 'BEGIN { exit !(slack < 0) }'; then
    status=1
    printf "  %-9s %5s  %s\n" slack_ns depth "start -> end  [unit models]"
    if [ $whole = 1 ]; then
      failing_paths "$assembled" assembled
      for model in $models; do
        failing_paths "$reports/atq_unit_${model}_ports.rpt" "register to register" "$model: " \
          2>/dev/null
        failing_paths "$reports/atq_unit_$model.rpt" internal "$model: " 2>/dev/null
      done
    else
      failing_paths "$timing" buffered
    fi
  fi
done
exit $status
