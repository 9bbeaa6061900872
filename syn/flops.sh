#!/bin/bash
# List the flop arrays of the synthesized parts that hold more than a given number of bits
set -euo pipefail
parts=$1
limit=${2:-4096}
printf '%-10s %8s  %s\n' unit bits register
for netlist in "$parts"/ntv_*/results/asap7/ntv_*/base/1_2_yosys.v; do
  unit=$(basename "$(dirname "$(dirname "$netlist")")")
  [ "$unit" = ntv_top ] && continue
  # Strip the bit index and the cell suffix from each flop name, then count per register
  grep -E '^ +DFF[A-Za-z0-9]*_ASAP7_75t_[RLS] ' "$netlist" |
    awk '{ name = $2; sub(/^\\/, "", name); sub(/\$_[A-Z0-9_]+_$/, "", name)
           sub(/(\[[0-9]+\])+$/, "", name); count[name]++ }
         END { for (name in count) print count[name], name }' |
    awk -v limit="$limit" -v unit="$unit" '$1 > limit { printf "%-10s %8d  %s\n", unit, $1, $2 }' |
    sort -k2,2nr
done
