#!/bin/bash
# Count the memory macros of every unit from the elaborated design, without synthesis
set -euo pipefail
yosys=${YOSYS:-yosys}
macros="fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeregfile_32x46
  fakeregfile_64x64 fakeregfile_128x64"
dir=$(mktemp -d)
trap 'rm -rf "$dir"' EXIT

# List the instances of each macro in the flattened design
script="read_slang -f rtl/ntv_top.f -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions"
script="$script --top ntv_top; hierarchy -top ntv_top; blackbox fake*; flatten"
for macro in $macros; do
  script="$script; tee -q -o $dir/$macro select -list t:$macro t:$macro\$*"
done
echo "macros: elaborating ntv_top"
$yosys -q -p "$script" >/dev/null

# Count them per unit, the first level of the instance name
printf '%-8s %6s  %s\n' unit macros "by macro"
for macro in $macros; do
  awk -F/ -v macro="$macro" 'NF == 2 { split($2, path, "."); print path[1], macro }' "$dir/$macro"
done | sort | uniq -c | awk '
  $2 != unit { if (unit != "") printf "%-8s %6d %s\n", unit, count, detail; unit = $2; count = 0; detail = "" }
  { count += $1; total += $1; detail = detail sprintf("  %d %s", $1, $3) }
  END { if (unit != "") printf "%-8s %6d %s\n", unit, count, detail; printf "%-8s %6d\n", "total", total }'
