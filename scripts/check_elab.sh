#!/bin/bash
# Elaboration log checks
set -euo pipefail
log="$1"
if [ ! -s "$log" ]; then
  echo "elab: no Yosys log at $log" >&2
  exit 1
fi
if grep -q "Found and reported 0 problems" "$log"; then
  echo "elab: no latch, loop, undriven or multiply driven net"
else
  echo "elab: Yosys check did not report a clean design" >&2
  exit 1
fi
