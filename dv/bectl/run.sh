#!/bin/bash
# Build and run the ntv_bectl unit test
set -u
build="${1:-build/bectl}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
mkdir -p "$build"
cd "$root"

echo "test-bectl: building in $build"
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j 2 \
    --x-initial unique --x-assign unique \
    -CFLAGS "-O2 -std=c++17 -I$root/dv/model" \
    --top-module tb_bectl --Mdir "$build/obj" -o tb_bectl \
    -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/bectl/ntv_bectl.f \
    rtl/lib/ntv_fifo_check.sv -f rtl/bectl/ntv_bectl_check.f \
    dv/bectl/tb_bectl.sv dv/bectl/tb_bectl.cpp dv/model/records.cpp \
    > "$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "test-bectl: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
# case 0 random stalls, 1 watchdog, 2 slow front end, 3 ring wrap, 4 throughput, 5 context reset,
# 6 watchdog with the end record still unpublished, 7 slow back end with two pictures held,
# 8 context reset with two pictures of the context held and one of another waiting,
# 9 flushed picture followed by a queued picture of another context in a small ring,
# 10 context reset with a picture of another context in the back end and one of the context queued,
# 11 watchdog and 12 context reset while ntv_mvp finishes a motion store burst of the flushed picture,
# 13 MBAFF frames with conceal runs,
# 14 error response to the first record read of a picture and 15 context reset while the back end
# waits for a picture's first record, both after pictures of the other context,
# 16 context reset after a picture's report while its last steps drain,
# 17 watchdog and 18 context reset while ntv_refc holds a reference read of the flushed picture,
# 19 watchdog and 20 context reset while ntv_dbf takes 70,000 cycles to report the flushed picture,
# 21 co-located read pending after every picture and 22 context reset while one is pending
for run in "0 1" "0 2" "0 3" "1 1" "2 1" "3 1" "3 2" "4 1" "5 1" "5 2" "6 1" "6 2" \
    "13 1" "13 2" "13 3" "14 1" "14 2" "14 3" "15 1" "15 2" "15 3" "16 1" "16 2" "16 3" \
    "7 1" "7 2" "8 1" "8 2" "8 3" "9 1" "9 2" "10 1" "10 2" "11 1" "11 2" "12 1" "12 2" \
    "17 1" "17 2" "18 1" "18 2" \
    "19 1" "19 2" "20 1" "20 2" "21 1" "21 2" "22 1" "22 2"; do
  set -- $run
  id="bectl-case$1-seed$2"
  log="$build/$id.log"
  echo "$id: running"
  timeout 300 "$build/obj/tb_bectl" +case=$1 +seed=$2 +verilator+rand+reset+2 +verilator+seed+$2 > "$log" 2>&1
  if grep -q "passed$" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
    echo "$id: passed ($(grep -o '[0-9]* macroblocks, [0-9]* pulses, [0-9]* cycles' "$log"))"
    passed=$((passed + 1))
  elif grep -qx "$id.*" dv/xfail.txt 2>/dev/null; then
    echo "$id: known issue"
  else
    echo "$id: FAILED"
    grep -m 10 "bectl:\|%Error\|Assertion" "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
