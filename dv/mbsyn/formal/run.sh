#!/bin/bash
# Proofs that the syntax ring writer never overwrites unread words nor leaves the ring
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=${1:-build/mbsyn}/formal
mkdir -p "$build"
command -v sby >/dev/null || { echo "formal-mbsyn: sby is missing" >&2; echo "0 passed, 1 failed"; exit 1; }

passed=0
failed=0
cp dv/mbsyn/formal/ntv_mbsyn_ring_formal.sv dv/mbsyn/formal/ntv_mbsyn_ring.sby "$build/"
sed -i "s#\.\./\.\./\.\./#$PWD/#" "$build/ntv_mbsyn_ring.sby"

# Check that the harness reaches a write after the reader wraps, then run the proof
for task in cover prove; do
  echo "formal-mbsyn: ntv_mbsyn_ring $task"
  log="$build/ntv_mbsyn_ring_$task.log"
  if (cd "$build" && timeout 3600 sby -f ntv_mbsyn_ring.sby "$task" >"ntv_mbsyn_ring_$task.log" 2>&1) &&
    grep -q "DONE (PASS" "$log"; then
    echo "formal-mbsyn: $task passed"
    passed=$((passed + 1))
  else
    grep "summary" "$log" | tail -3
    echo "formal-mbsyn: $task FAILED"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
