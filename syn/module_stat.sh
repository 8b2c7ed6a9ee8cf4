#!/bin/bash
# ============================================================================
# module_stat.sh : word-level and mapped statistics of one module
# ============================================================================
# usage: syn/module_stat.sh <build folder> <label> <module> [PARAM=value]...
#
# The word-level statistics are taken after proc with every instance kept,
# before any technology mapping. The mapped count flattens the module and
# maps it with ABC's default script to the typical IHP SG13G2 library, so it
# runs in minutes where the flow takes an hour, and it comes out smaller
# than the flow's speed mapping. It is for comparing parts of a unit.
set -e
build=$1
label=$2
module=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
library=${PLATFORM_DIR:-/opt/orfs/flow/platforms/ihp-sg13g2}/lib/sg13g2_stdcell_typ_1p20V_25C.lib
mkdir -p "$build"
cd "$root"

# Sources and parameters
lists=$(sed -n 's/^-f //p' rtl/atq.f)
files=$(cat $lists | tr '\n' ' ')
params=""
for param in "$@"; do
  params="$params -G $param"
done

# SRAM macros as black boxes, as in the flow
sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram/lib
macro_libs=""
macro_args=""
stat_libs="-liberty $library"
for name in $(cd "$sram" && ls RM_IHPSG13_[12]P_*_c2_bm_bist_typ_1p20V_25C.lib | sed 's/_typ_1p20V_25C.lib$//'); do
  macro_libs="$macro_libs read_liberty -lib $sram/${name}_typ_1p20V_25C.lib;"
  macro_args="$macro_args --blackboxed-module $name"
  stat_libs="$stat_libs -liberty $sram/${name}_typ_1p20V_25C.lib"
done

read_rtl="$macro_libs read_slang -D SYNTHESIS -D ATQ_SRAM_MACROS --compat=vcs --ignore-assertions \
  -I rtl/include --unroll-limit=1000000 $macro_args $params --top $module $files"

# Word level
yosys -q -l "$build/$label.word.log" -p "$read_rtl --keep-hierarchy; hierarchy -top $module; \
  proc; opt -fast; stat -width" > /dev/null

# Mapped
dont_use="-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2"
yosys -q -l "$build/$label.map.log" -p "$read_rtl; synth -flatten -top $module -noshare; \
  dfflibmap -liberty $library; abc -liberty $library $dont_use; opt_clean; \
  stat $stat_libs" > /dev/null

# One summary line from the last statistics of the mapped run
awk -v label="$label" '
  /Printing statistics/ { cells = ""; flops = 0; macros = 0; area = "" }
  $NF == "cells" && $1 ~ /^[0-9]+$/ { cells = $1 }
  $NF ~ /^sg13g2_s?df/ { flops += $1 }
  $NF ~ /^RM_IHPSG13_/ { macros += $1 }
  /Chip area for module/ { area = $NF }
  END {
    if (cells == "" || area == "") { print label ": FAIL, no statistics"; exit 1 }
    printf "%-32s %8d cells %7d flops %3d macros %12.0f um2\n", label, cells, flops, macros, area
  }' "$build/$label.map.log"
