#!/bin/bash
# Key of a part from its sources and the flow settings
# Usage: syn/part_key.sh <part> <mock> [extra sources]
# The key covers every source file of the part by name and content, the flow configuration,
# the constraints, the memory stand-in setting and the Yosys version. The macro models in
# rtl/lib/sim are left out, because synthesis replaces them by black boxes.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
part=$1
mock=$2
shift 2
cd "$root"

# List the sources as make synth-<unit> reads them, and the whole design for the top wiring
unit=${part#ntv_}
case "$part" in
  ntv_top)
    lists="rtl/ntv_top.f"
    ;;
  *)
    test -f "rtl/$unit/ntv_$unit.f" || { echo "key: no file list for $part" >&2; exit 1; }
    lists="rtl/ntv_pkg.f rtl/ntv_if.f rtl/ntv_lib.f rtl/$unit/ntv_$unit.f $*"
    ;;
esac

# Hash names and contents in a fixed order
manifest="part $part
mock $mock
$(yosys -V)"
for file in $(syn/flist.sh . $lists | sed "s|^\./||" | grep -v "^rtl/lib/sim/" | sort -u) \
  syn/config.mk syn/constraint.sdc; do
  test -f "$file" || { echo "key: $file not found" >&2; exit 1; }
  manifest="$manifest
file $file $(sha256sum <"$file" | cut -d' ' -f1)"
done
echo "$manifest" | sha256sum | cut -d' ' -f1
