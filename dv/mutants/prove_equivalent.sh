#!/bin/bash
# Prove listed survivors equivalent to the product
#
# Each row of dv/mutants/equivalent.txt names a mutant, the top module of the proof, an extra
# source (a wrapper for a package function, or -) and the sources that come before the mutated
# file. The row's fault is applied to a copy of its file, and the design read with the
# original file is compared against the design read with the copy. The memory macros are the
# same on both sides and are kept as black boxes.
#
# A plain top runs eqy, and a proof that eqy does not finish with every partition proved fails.
# A top written as equiv:name runs the Yosys equiv passes on the flattened module. They pair
# every register and net of the two designs by name and prove each pair from its paired
# inputs, so they suit a module whose eqy run has thousands of partitions. Such a proof fails
# unless equiv_status finds every pair proved.
set -uo pipefail
table=dv/mutants/mutants.tsv
list=dv/mutants/equivalent.txt
work="${BUILD:-build}/mutants/eqy"
only="${MUTANTS:-}"
export TMPDIR=/tmp

for tool in eqy yosys python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "prove: required tool $tool is missing"
    exit 1
  fi
done
mkdir -p "$work"
work=$(cd "$work" && pwd)

failed=0
proved=0
while IFS=$'\t' read -r id top extra sources _; do
  if [ -n "$only" ] && ! grep -qw "$id" <<<"$only"; then
    continue
  fi
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "prove: $id is not in $table"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
  dir="$work/$id"
  rm -rf "$dir"
  mkdir -p "$dir/gate"
  gate_file="$dir/gate/$(basename "$file")"

  # Apply the fault on the one line that holds the drawn text
  if ! python3 - "$file" "$line" "$old" "$new" "$gate_file" <<'PY'; then
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
found = [n for n, text in enumerate(lines) if text.strip() == old.strip()]
at = line - 1 if line - 1 in found else (found[0] if len(found) == 1 else -1)
if at < 0:
    sys.exit(1)
indent = lines[at][: len(lines[at]) - len(lines[at].lstrip())]
lines[at] = indent + new
open(out, "w").write("\n".join(lines))
PY
    echo "prove: $id text not found once in $file"
    failed=$((failed + 1))
    continue
  fi
  [ "$extra" = - ] && extra=
  method=eqy
  if [ "${top#equiv:}" != "$top" ]; then
    method=equiv
    top=${top#equiv:}
  fi
  read_options="--top $top --keep-hierarchy --allow-toplevel-iface-ports -D SYNTHESIS --ignore-assertions"

  # Pair the two flattened designs by name and prove every pair
  if [ "$method" = equiv ]; then
    cat >"$dir/$id.ys" <<EOC
read_slang $sources $file $extra $read_options
blackbox fake*
prep -top $top
memory_map
flatten
rename $top gold
design -stash gold
read_slang $sources $gate_file $extra $read_options
blackbox fake*
prep -top $top
memory_map
flatten
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -undef
equiv_status -assert
EOC
    echo "prove: $id on $top (equiv)"
    yosys -q -l "$dir/equiv.log" "$dir/$id.ys" >/dev/null 2>&1
    if grep -q "Equivalence successfully proven" "$dir/equiv.log"; then
      echo "prove: $id equivalent ($(grep -o '[0-9]* are proven' "$dir/equiv.log" | tail -n 1 | cut -d' ' -f1) pairs)"
      proved=$((proved + 1))
    else
      echo "prove: $id not proved (log: $dir/equiv.log)"
      grep -E "ERROR|failed|unproven" "$dir/equiv.log" | head -n 5
      failed=$((failed + 1))
    fi
    continue
  fi
  cat >"$dir/$id.eqy" <<EOC
[gold]
read_slang $sources $file $extra $read_options
blackbox fake*
prep -top $top
memory_map

[gate]
read_slang $sources $gate_file $extra $read_options
blackbox fake*
prep -top $top
memory_map

[strategy sat]
use sat
depth 5
EOC

  # Prove, then require eqy's own success line
  echo "prove: $id on $top"
  eqy -f "$dir/$id.eqy" -d "$dir/run" >"$dir/eqy.log" 2>&1
  if grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "prove: $id equivalent ($(grep -c 'Proved equivalence of partition' "$dir/eqy.log") partitions)"
    proved=$((proved + 1))
  else
    echo "prove: $id not proved (log: $dir/eqy.log)"
    grep -E "ERROR|Failed|failed" "$dir/eqy.log" | head -n 5
    failed=$((failed + 1))
  fi
done < <(grep -v '^#' "$list")
echo "prove: $proved proved, $failed failed"
[ "$failed" -eq 0 ] && [ "$proved" -gt 0 ]
