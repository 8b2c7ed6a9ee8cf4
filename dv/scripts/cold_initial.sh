#!/usr/bin/env bash
# ============================================================================
# cold_initial.sh : build long testbench coroutines without optimization
# ============================================================================
# usage: cold_initial.sh <model directory> <model prefix>
set -eu
dir="$1"
prefix="$2"
classes="$dir/${prefix}_classes.mk"

# Verilator inlines every test task into the coroutine of the main initial
# block, which grows to about 60,000 lines in tb_top. Its file is moved to
# the cold list, which is compiled at -O0, because -O1 takes ten times longer
# on it and the top-level runs spend their time in the design. The shorter
# coroutines of the unit testbenches drive their unit on every cycle and stay
# at -O1 (unit_rsv ran three times slower with them at -O0).
grep -q '^VM_PARALLEL_BUILDS = 1' "$classes" || exit 0

for file in "$dir/${prefix}___024root__"[0-9]*.cpp; do
  [ -e "$file" ] || continue
  longest=$(awk '
    /^VlCoroutine .*\) \{$/ { inside = 1; count = 0; next }
    inside && /^}/ { if (count > longest) longest = count; inside = 0 }
    inside { count++ }
    END { print longest + 0 }
  ' "$file")
  [ "$longest" -ge 40000 ] || continue

  class=$(basename "$file" .cpp)
  sed -i -E "/^[[:space:]]+${class}( \\\\)?\$/d" "$classes"
  echo "VM_CLASSES_SLOW += $class" >> "$classes"
  echo "cold: $class"
done
