#!/bin/bash
# ============================================================================
# unit_timing.sh : unit estimates and assembled timing of a kept netlist
# ============================================================================
# usage: syn/unit_timing.sh <build folder> <run> <jobs> <time limit in s>
#                           [<module> <model>]
# Every unit module that the top level instantiates is timed in its own
# OpenROAD run (timing.tcl with ATQ_MODULE) and written as a timing model.
# The top level is then timed in OpenSTA with the models in place.
#
# The buffering estimate did not end on the 16-port plane in an hour, so the
# units named by ATQ_NESTED, by default the plane of a 16-port run, are timed
# the same way one level down: each of their kept modules is timed alone,
# and the unit is then timed in OpenSTA with those models in place and
# written as a model itself.
#
# The unit runs take the job slots of a calling make, so that a whole-switch
# run of make synth shares its jobs with the unit runs, and otherwise <jobs>
# of their own. The script times one unit alone when a module is named.
set -u
build=$1
run=$2
jobs=$3
limit=$4
single=${5-}
single_model=${6-}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$build/$run
base=ihp-sg13g2/$run/base
results=$dir/results/$base
netlist=$results/1_2_yosys.v
reports=$dir/reports/$base
objects=$dir/objects/$base
ports=${run##*_}
top=${run%_*}
nested=${ATQ_NESTED-$([ "$ports" -ge 16 ] && echo atq_plane)}
libs="$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
libs+=" $(ls "$PDK_ROOT"/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib | tr '\n' ' ')"

if [ ! -s "$netlist" ]; then
  echo "unit_timing: no netlist $netlist"
  exit 1
fi
mkdir -p "$reports" "$objects"

# ----------------------------------------------------------------------------
# Unit runs
# ----------------------------------------------------------------------------
unit() {
  local module=$1
  local model=$2
  cd "$dir" || exit 1
  if [[ " $nested " == *" ${module%%\$*} "* ]]; then
    nested_unit "$module" "$model"
    return
  fi
  python3 "$root/syn/netlist_units.py" module "$netlist" "$module" \
    "$results/atq_unit_$model.v" "$model" || { echo "unit_timing: $model not written"; return; }
  /usr/bin/time -f '%e s %M KB %U %S' -o "$reports/atq_unit_$model.time" \
    timeout "$limit" make --no-print-directory --no-keep-going -j1 -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" ATQ_RUN="$run" ATQ_TOP="$top" ATQ_PORTS="$ports" \
    NUM_CORES=1 run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM="atq_unit_$model" \
    ATQ_MODULE="$model" ATQ_NETLIST="atq_unit_$model.v" ATQ_REPORT="atq_unit_$model.rpt" \
    ATQ_MODEL="$objects/$model.lib" ATQ_MODEL_CELL="$model" > "$dir/unit_$model.log" 2>&1
  if [ -s "$objects/$model.lib" ] && grep -q '^==== buffered' "$reports/atq_unit_$model.rpt"; then
    echo "unit_timing: $model done in $(cat "$reports/atq_unit_$model.time")"
  else
    echo "unit_timing: $model failed, $dir/unit_$model.log"
  fi
}

# A unit timed from the models of its kept modules, one after another
nested_unit() {
  local module=$1
  local model=$2
  local unit_libs=$libs
  local sub submodel
  python3 "$root/syn/netlist_units.py" units "$netlist" "$module" > "$objects/atq_units_$model.txt" \
    || { echo "unit_timing: $model failed, no list of its modules"; return; }
  while read -r sub submodel _; do
    [ -s "$objects/$submodel.lib" ] || unit "$sub" "$submodel"
    if [ ! -s "$objects/$submodel.lib" ]; then
      echo "unit_timing: $model failed, no model of $sub"
      return
    fi
    unit_libs+=" $objects/$submodel.lib"
  done < "$objects/atq_units_$model.txt"
  python3 "$root/syn/netlist_units.py" top "$netlist" "$module" "$objects/atq_unit_$model.v" \
    "$model" || { echo "unit_timing: $model not written"; return; }
  ATQ_LIBS="$unit_libs" ATQ_TOP="$model" ATQ_TOP_NETLIST="$objects/atq_unit_$model.v" \
    ATQ_SDC="$root/syn/atq.sdc" ATQ_REPORT="$reports/atq_unit_$model.rpt" \
    ATQ_MODEL="$objects/$model.lib" ATQ_MODEL_CELL="$model" \
    /usr/bin/time -f '%e s %M KB %U %S' -o "$reports/atq_unit_$model.time" \
    timeout "$limit" sta -no_init -no_splash -exit "$root/syn/assemble.tcl" > "$dir/unit_$model.log" 2>&1
  if [ -s "$objects/$model.lib" ] && grep -q '^==== assembled' "$reports/atq_unit_$model.rpt"; then
    echo "unit_timing: $model done from its modules in $(cat "$reports/atq_unit_$model.time")"
  else
    echo "unit_timing: $model failed, $dir/unit_$model.log"
  fi
}
if [ -n "$single" ]; then
  unit "$single" "$single_model"
  exit 0
fi

# A unit whose model exists from an earlier run is not timed again. The
# units are listed largest first, and make starts them in that order.
python3 "$root/syn/netlist_units.py" units "$netlist" "$top" > "$objects/atq_units.txt" || exit 1
unit_make=$objects/atq_units.mk
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  echo "all:"
  while read -r module model _; do
    [ -s "$objects/$model.lib" ] && continue
    command=$(printf '%q ' "$root/syn/unit_timing.sh" "$build" "$run" "$jobs" "$limit" "$module" "$model")
    echo "all: unit_$model"
    echo "unit_$model:"
    printf '\t@%s\n' "${command//\$/\$\$}"
  done < "$objects/atq_units.txt"
} > "$unit_make"
if [[ " ${MAKEFLAGS-} " == *jobserver* ]]; then
  make --no-print-directory -k -f "$unit_make"
else
  make --no-print-directory -k -j"$jobs" -f "$unit_make"
fi

# ----------------------------------------------------------------------------
# Assembled top level
# ----------------------------------------------------------------------------
status=0
while read -r module model _; do
  if [ ! -s "$objects/$model.lib" ]; then
    echo "unit_timing: no model of $module, the top level is not timed"
    status=1
  fi
  libs+=" $objects/$model.lib"
done < "$objects/atq_units.txt"
[ $status = 0 ] || exit 1

python3 "$root/syn/netlist_units.py" top "$netlist" "$top" "$objects/atq_assembled.v" || exit 1
ATQ_LIBS="$libs" ATQ_TOP="$top" ATQ_TOP_NETLIST="$objects/atq_assembled.v" ATQ_SDC="$root/syn/atq.sdc" \
  ATQ_REPORT="$reports/atq_assembled.rpt" \
  /usr/bin/time -f '%e s %M KB %U %S' -o "$reports/atq_assembled.time" \
  sta -no_init -no_splash -exit "$root/syn/assemble.tcl" > "$dir/assembled.log" 2>&1
if ! grep -q '^==== assembled' "$reports/atq_assembled.rpt" 2>/dev/null \
  || ! grep -q 'slack' "$reports/atq_assembled.rpt"; then
  echo "unit_timing: assembled timing failed, $dir/assembled.log"
  exit 1
fi
echo "unit_timing: assembled timing done in $(cat "$reports/atq_assembled.time")"
