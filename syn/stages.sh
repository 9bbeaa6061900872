#!/bin/bash
# Print the elapsed time and peak memory of every step of make synth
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
  if [ ! -f "$log" ] && [ -s "$(dirname "$stat")/../../../../results/asap7/$part/base/1_2_yosys.key" ]; then
    printf '%-12s %-24s netlist taken by its key, no flow log\n' "$part" "$(basename "$log" .log)"
    return
  fi
  line=$(grep -h "^Elapsed time:" "$log" 2>/dev/null | tail -1)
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
file=$work/ntv_top/logs/asap7/ntv_top/base/1_1_yosys_canonicalize.log
[ -f "$file" ] && row ntv_top "$file"

# Add the OpenSTA steps, which log their own time and peak
for log in "$work"/ntv_top_parts/*/model/model.log "$work"/ntv_top/ntv_top.log; do
  [ -f "$log" ] || continue
  part=$(basename "$(dirname "$(dirname "$log")")")
  [ "$log" = "$work/ntv_top/ntv_top.log" ] && part=ntv_top
  awk -v part="$part" -v step="$(basename "$log" .log)" '$1 == "peak_kb" {
    printf "%-12s %-24s %9.0fs %9.0f\n", part, step, $4, $2 / 1024 }' "$log" | tail -n 1
done
if [ "$missing" -gt 0 ]; then
  echo "synth: $missing steps have no time"
  exit 1
fi
