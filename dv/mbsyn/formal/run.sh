#!/bin/bash
# Bounded proof that the syntax ring writer never overwrites unread words
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=${1:-build/mbsyn}/formal
mkdir -p "$build"
command -v sby >/dev/null || { echo "formal-mbsyn: sby is missing" >&2; echo "0 passed, 1 failed"; exit 1; }

passed=0
failed=0
cp dv/mbsyn/formal/ntv_mbsyn_ring_formal.sv dv/mbsyn/formal/ntv_mbsyn_ring.sby "$build/"
sed -i "s#\.\./\.\./\.\./#$PWD/#" "$build/ntv_mbsyn_ring.sby"
sed 's/^mode bmc/mode cover/' "$build/ntv_mbsyn_ring.sby" >"$build/ntv_mbsyn_ring_cover.sby"

# Check that the harness reaches a write after the reader wraps, then run the proof
for task in ntv_mbsyn_ring_cover ntv_mbsyn_ring; do
  echo "formal-mbsyn: $task"
  if (cd "$build" && timeout 3600 sby -f "$task.sby" >"$task.log" 2>&1) && grep -q "DONE (PASS" "$build/$task.log"; then
    echo "formal-mbsyn: $task passed"
    passed=$((passed + 1))
  else
    grep "summary" "$build/$task.log" | tail -3
    echo "formal-mbsyn: $task FAILED"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
