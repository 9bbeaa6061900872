#!/bin/bash
# Check one Yosys elaboration log
set -euo pipefail
log="$1"
name="${2:-design}"
if [ ! -s "$log" ]; then
  echo "elab: $name has no Yosys log at $log" >&2
  exit 1
fi
if grep -q "^ERROR" "$log"; then
  grep -m 5 -A 3 "^ERROR" "$log" >&2
  echo "elab: $name failed" >&2
  exit 1
fi
if grep -q "Found and reported 0 problems" "$log"; then
  echo "elab: $name has no latch, loop, undriven or multiply driven net"
else
  echo "elab: $name: Yosys check did not report a clean design" >&2
  exit 1
fi
