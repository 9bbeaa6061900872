#!/bin/bash
# Build and run the ntv_refc unit test against the reference model
set -u
build="${1:-build/refc}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
mkdir -p "$build"
cd "$root"

echo "test-refc: building in $build"
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j 2 \
    --x-initial unique --x-assign unique \
    -CFLAGS "-O2 -std=c++17" \
    --top-module tb_refc --Mdir "$build/obj" -o tb_refc \
    -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/refc/ntv_refc.f \
    -f rtl/refc/ntv_refc_check.f \
    dv/refc/tb_refc.sv \
    > "$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "test-refc: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
# case: name, seed, line order (1 frame, 0 parity-split), mode, macroblocks, percent of cycles
# inter is ready, a flush (1) or reset (2) after a third and two thirds of the macroblocks, and
# a field picture (1) that reads fields, and an MBAFF frame (1) with random field and frame pairs
# mode 0 random shapes and far vectors in a small picture, 1 a 1080p stream with coherent
# motion, 2 sixteen bi-predicted 4x4 partitions per macroblock with random references and
# vectors, 3 the same partitions with coherent motion in a 1080p stream, 4 the same partitions
# with every luma window on the same lines of one cache set in up to eight references, 5 B_Skip,
# B_Direct_16x16 and B_8x8 macroblocks with direct sub-macroblocks in a 1080p stream, then
# direct_8x8_inference_flag (1) of the B slice, and last a handover (1): each flush comes with a
# read offered to a held port, and the next picture is of another context and job
for run in "random-frame 1 1 0 60 67" "random-field 2 0 0 60 67" "random-frame 3 1 0 60 67" \
           "random-field 4 0 0 60 67" "stream-frame 5 1 1 240 100" "stream-field 6 0 1 240 100" \
           "worst-frame 7 1 2 30 100" "worst-field 8 0 2 30 100" \
           "coherent4x4-frame 9 1 3 60 100" "coherent4x4-field 10 0 3 60 100" \
           "flush-frame 11 1 0 60 67 1" "flush-field 12 0 0 60 67 1" \
           "reset-frame 13 1 0 60 67 2" "reset-field 14 0 0 60 67 2" \
           "oneset-frame 15 1 4 30 100" "oneset-frame 16 1 4 30 67" \
           "fieldpic-random 17 0 0 60 67 0 1" "fieldpic-random 18 0 0 60 67 0 1" \
           "fieldpic-stream 19 0 1 240 100 0 1" "fieldpic-worst 20 0 2 30 100 0 1" \
           "fieldpic-flush 21 0 0 60 67 1 1" \
           "mbaff-random 22 0 0 60 67 0 0 1" "mbaff-random 23 0 0 60 67 0 0 1" \
           "mbaff-random 24 0 0 60 67 0 0 1" "mbaff-stream 25 0 1 240 100 0 0 1" \
           "mbaff-worst 26 0 2 30 100 0 0 1" "mbaff-coherent4x4 27 0 3 60 100 0 0 1" \
           "mbaff-flush 28 0 0 60 67 1 0 1" "mbaff-reset 29 0 0 60 67 2 0 1" \
           "direct4x4-frame 30 1 5 240 100 0 0 0 0" "direct8x8-frame 31 1 5 240 100 0 0 0 1" \
           "direct4x4-field 32 0 5 240 100 0 0 0 0" "direct8x8-field 33 0 5 240 100 0 0 0 1" \
           "direct8x8-fieldpic 34 0 5 240 100 0 1 0 1" "direct8x8-mbaff 35 0 5 240 100 0 0 1 1" \
           "direct8x8-flush 36 1 5 120 67 1 0 0 1" \
           "handover-frame 37 1 0 60 67 1 0 0 0 1" "handover-field 38 0 0 60 67 1 0 0 0 1" \
           "handover-fieldpic 39 0 0 60 67 1 1 0 0 1" "handover-mbaff 40 0 0 60 67 1 0 1 0 1" \
           "handover-direct8x8 41 1 5 120 67 1 0 0 1 1"; do
  set -- $run
  id="refc-$1-seed$2"
  log="$build/$id.log"
  timeout 120 "$build/obj/tb_refc" +seed=$2 +frame=$3 +mode=$4 +mbs=$5 +ready=$6 +disrupt=${7:-0} +field_pic=${8:-0} +mbaff=${9:-0} +direct8x8=${10:-0} +handover=${11:-0} \
    +verilator+rand+reset+2 +verilator+seed+$2 > "$log" 2>&1
  if grep -q "refc: seed $2 passed" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
    echo "$id: passed ($(grep -o '[0-9]* macroblocks, .* times)' "$log"))"
    passed=$((passed + 1))
  elif grep -qx "$id.*" dv/xfail.txt 2>/dev/null; then
    echo "$id: known issue"
  else
    echo "$id: FAILED"
    grep -m 10 "refc:\|%Error\|Assertion" "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
