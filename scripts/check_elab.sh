#!/bin/bash
# Check one Yosys elaboration log
set -euo pipefail
log="$1"
name="${2:-design}"
checks="${3:-1}"
if [ ! -s "$log" ]; then
  echo "elab: $name has no Yosys log at $log" >&2
  exit 1
fi
if grep -q "^ERROR" "$log"; then
  # Show the first problems and the error, the log has the rest
  grep -E "^Warning|^ +(cell|wire|port) " "$log" | head -n 30 >&2 || true
  grep -m 1 "^ERROR" "$log" >&2
  echo "elab: $name failed, see $log" >&2
  exit 1
fi

# Count the clean check passes, one per check command
clean=$(grep -c "Found and reported 0 problems" "$log" || true)
if [ "$clean" -eq "$checks" ]; then
  echo "elab: $name has no latch, loop, undriven or multiply driven net"
else
  echo "elab: $name: $clean of $checks Yosys checks reported a clean design" >&2
  exit 1
fi
