#!/bin/bash
# Print the elapsed time and peak memory of every flow step of the top run
set -uo pipefail
work=$1
shift
missing=0
printf '%-12s %-24s %10s %9s\n' part step elapsed peak_mb
row() {
  local part=$1 log=$2
  local line
  line=$(grep -h "^Elapsed time:" "$log" | tail -1)
  if [ -z "$line" ]; then
    printf '%-12s %-24s no time in %s\n' "$part" "$(basename "$log" .log)" "$log"
    missing=$((missing + 1))
    return
  fi
  echo "$line" | awk -v part="$part" -v step="$(basename "$log" .log)" \
    '{ for (i = 1; i <= NF; i++) { if ($i == "time:" && $(i - 1) == "Elapsed") t = $(i + 1); if ($i == "memory:") m = $(i + 1) }
       sub(/\[h:\]min:sec\./, "", t); sub(/KB\./, "", m)
       printf "%-12s %-24s %10s %9.0f\n", part, step, t, m / 1024 }'
}
for part in "$@"; do
  dir=$work/ntv_top_parts/$part/logs/asap7/$part/base
  row "$part" "$dir/1_2_yosys.log"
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
