#!/bin/bash
# Print the elapsed time and peak memory of every flow step of the top run
set -uo pipefail
work=$1
shift
missing=0
printf '%-12s %-24s %10s %9s %9s %7s %11s\n' part step elapsed peak_mb cells macros area_um2
row() {
  local part=$1 log=$2 stat=${3:-}
  local line cells=- macros=- area=-
  if [ -n "$stat" ] && [ -s "$stat" ]; then
    cells=$(awk '/=== design hierarchy ===/ { found = 1 } found && $NF == "cells" { print $1; exit }' "$stat")
    macros=$(awk '/=== design hierarchy ===/ { found = 1 } found && $NF ~ /^fake/ { n += $1 }
      END { print n + 0 }' "$stat")
    area=$(awk '/Chip area for top module/ { printf "%.0f", $NF; exit }' "$stat")
    cells=${cells:--}
    area=${area:--}
  fi
  line=$(grep -h "^Elapsed time:" "$log" | tail -1)
  if [ -z "$line" ]; then
    printf '%-12s %-24s no time in %s\n' "$part" "$(basename "$log" .log)" "$log"
    missing=$((missing + 1))
    return
  fi
  echo "$line" | awk -v part="$part" -v step="$(basename "$log" .log)" -v cells="$cells" -v macros="$macros" -v area="$area" \
    '{ for (i = 1; i <= NF; i++) { if ($i == "time:" && $(i - 1) == "Elapsed") t = $(i + 1); if ($i == "memory:") m = $(i + 1) }
       sub(/\[h:\]min:sec\./, "", t); sub(/KB\./, "", m)
       printf "%-12s %-24s %10s %9.0f %9s %7s %11s\n", part, step, t, m / 1024, cells, macros, area }'
}
for part in "$@"; do
  dir=$work/ntv_top_parts/$part
  row "$part" "$dir/logs/asap7/$part/base/1_2_yosys.log" "$dir/reports/asap7/$part/base/synth_stat.txt"
done
for log in 1_1_yosys_canonicalize 1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell \
  2_4_floorplan_pdn ntv_timing ntv_units; do
  file=$work/ntv_top/logs/asap7/ntv_top/base/$log.log
  [ -f "$file" ] && row ntv_top "$file"
done
if [ "$missing" -gt 0 ]; then
  echo "synth: $missing steps have no time"
  exit 1
fi
