#!/bin/bash
# Run the ntv_cabac SymbiYosys proofs
set -uo pipefail
cd "$(dirname "$0")/../.."
build="${1:-build/cabac/formal}"
mkdir -p "$build"

passed=0
failed=0
for proof in ntv_cabac_step; do
  echo "formal-cabac: proving $proof"
  if timeout 1200 sby -f -d "$build/$proof" "formal/cabac/$proof.sby" >"$build/$proof.log" 2>&1 &&
    grep -q "DONE (PASS" "$build/$proof.log"; then
    echo "formal-cabac: $proof passed"
    passed=$((passed + 1))
  else
    tail -n 20 "$build/$proof.log"
    echo "formal-cabac: $proof failed"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
