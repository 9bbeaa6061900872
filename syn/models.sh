#!/bin/bash
# Timing and timing model of every synthesized part
# Usage: syn/models.sh <parts folder> <jobs> <memory MB per job> <part>...
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
parts_dir=$1
jobs=$2
memory_mb=$3
shift 3

# Time one part, unless its models have the key of its netlist
model() {
  local part=$1
  local base=$parts_dir/$part/results/asap7/$part/base
  local out=$parts_dir/$part/model
  if [ ! -s "$base/1_2_yosys.key" ] || [ ! -s "$base/1_2_yosys.v" ]; then
    echo "model: $part has no netlist with a key in $base"
    return 1
  fi
  if cmp -s "$base/1_2_yosys.key" "$out/model.key" && [ -s "$out/${part}_BC.lib" ]; then
    echo "model: $part up to date"
    return 0
  fi
  mkdir -p "$out"
  rm -f "$out/model.key"
  echo "model: $part started"
  if ! (ulimit -v $((memory_mb * 1024)) && NTV_TOOL=openroad NTV_PART=$part NTV_NETLIST=$base/1_2_yosys.v NTV_OUT=$out \
    "$root/syn/sta.sh" "$root/syn/part_timing.tcl" "$out/model.log"); then
    echo "model: $part failed, see $out/model.log"
    return 1
  fi
  for corner in WC BC; do
    python3 "$root/syn/port_model.py" --part "$part" --corner $corner "$out/ports.txt" \
      "$out/${part}_$corner.lib" || { echo "model: $part $corner model failed"; return 1; }
  done
  cp "$base/1_2_yosys.key" "$out/model.key"
  echo "model: $part finished, $(tail -n 1 "$out/model.log")"
}
export -f model
export root parts_dir memory_mb

# Run the parts side by side and fail when any of them failed
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'model {}'
