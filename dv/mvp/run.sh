#!/bin/bash
# Build and run the ntv_mvp unit test against the reference model
set -u
build="${1:-build/mvp}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
mkdir -p "$build"
cd "$root"

echo "test-mvp: building in $build"
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j 2 \
    --x-initial unique --x-assign unique \
    -CFLAGS "-O2 -std=c++17 -I$root/dv/model -I$root/dv/model/recon" \
    --top-module tb_mvp --Mdir "$build/obj" -o tb_mvp \
    -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/mvp/ntv_mvp.f \
    rtl/lib/ntv_fifo_check.sv -f rtl/mvp/ntv_mvp_check.f \
    dv/mvp/tb_mvp.sv dv/mvp/tb_mvp.cpp dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp \
    dv/model/records.cpp \
    > "$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "test-mvp: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
# case: name, seed, disruption of every picture after the first (0 none, 1 flush, 2 reset),
# least pulse period (0 as soon as ntv_mvp is ready), error responses on co-located reads,
# B slices cut short by a temporal conceal run (seeds from 20 on mix frames and fields, seeds from
# 40 on are MBAFF frames), and a picture width in macroblocks if not random. The split cases let
# MBAFF pictures with a pair split by a conceal run be RefPicList1[0]. The held cases hold the motion
# store port for 400 cycles across each flush, from the second beat of a burst (held) or from its
# first (heldfirst), and start the next picture as soon as ntv_mvp is ready. The colheld cases hold the
# co-located read port for 400 cycles across each flush, with a read waiting, and the colflight cases
# flush in the cycle after the first burst of an entry is taken and hold the port for 40 cycles. Both
# start the next picture as soon as ntv_mvp is ready. The tail cases end every picture with a copy
# of its last slice record and no macroblock after it, with the co-located read port held for 300
# cycles, and start the next picture once ntv_mvp is ready with no co-located read pending.
for run in "clean 1 0 0 0 0" "clean 2 0 0 0 0" "flush 3 1 0 0 0" "flush 4 1 0 0 0" "reset 5 2 0 0 0" \
    "reset 6 2 0 0 0" "period 7 0 150 0 0" "period 8 0 150 0 0" "period 9 0 100 0 0" \
    "period 11 0 100 0 0" "colerror 12 0 0 1 0" "colerror 14 0 0 1 0" "mixed 21 0 0 0 0" \
    "mixed 22 1 0 0 0" "mixed 23 0 150 0 0" "mixed 24 0 100 0 0" "mixed 25 0 0 0 0" \
    "mixed 26 0 150 0 0" "mixed 27 2 0 0 0" "bconceal 10 0 0 0 1" "bconceal 16 0 100 0 1" \
    "bconceal 31 1 0 0 1" "mbaff 41 0 0 0 0" "mbaff 42 0 0 0 0" "mbaff 43 1 0 0 0" \
    "mbaff 44 0 150 0 0" "mbaff 45 0 100 0 0" "mbaff 46 2 0 0 0" "mbaff 47 0 0 1 0" \
    "mbaff 48 0 0 0 1" "mbaff 49 0 0 0 0" "mbaff 50 0 150 0 0" "mbaff 51 0 100 0 0" \
    "mbaff 52 0 150 0 0" "wide 13 0 0 0 0 256" "wide 15 2 0 0 0 256" "wide 28 0 0 0 1 256" \
    "wide 53 0 0 0 0 256" "wide 54 1 0 0 1 256" "split 56 0 0 0 0" "split 57 0 100 0 0" \
    "split 61 0 150 0 0" "held 4 1 0 0 0" "held 22 1 0 0 0" "heldfirst 5 1 0 0 0" \
    "heldfirst 43 1 0 0 0" "colheld 3 1 0 0 0" "colheld 22 1 0 0 0" "colheld 31 1 0 0 1" \
    "colheld 43 1 0 0 0" "colflight 4 1 0 0 0" "colflight 22 1 0 0 0" "colflight 43 1 0 0 0" \
    "tail 10 0 0 0 1" "tail 24 0 0 0 1" "tail 44 0 0 0 1"; do
  set -- $run
  wide="${7:-0}"
  id="mvp-$1-seed$2"
  log="$build/$id.log"
  pictures=6
  [ "$1" = mixed ] && pictures=12
  [ "$1" = mbaff ] && pictures=8
  split=0
  if [ "$1" = split ]; then
    pictures=16
    split=1
  fi
  hold=0
  first=0
  [ "$1" = held ] && hold=400
  if [ "$1" = heldfirst ]; then
    hold=400
    first=1
  fi
  col_hold=0
  [ "$1" = colheld ] && col_hold=1
  [ "$1" = colflight ] && col_hold=2
  tail=0
  [ "$1" = tail ] && tail=1
  echo "test-mvp: running $id"
  timeout 300 "$build/obj/tb_mvp" +seed=$2 +pictures=$pictures +disrupt=$3 +period=$4 +col_error=$5 +b_conceal=$6 \
    +wide=$wide +split_col=$split +wr_hold=$hold +hold_first=$first +col_hold=$col_hold +tail=$tail +verilator+rand+reset+2 +verilator+seed+$2 > "$log" 2>&1
  if grep -q "mvp: seed $2 passed" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
    echo "$id: passed ($(grep -o '[0-9]* macroblocks, average [0-9]* cycles, worst [0-9]* cycles' "$log" | head -1))"
    grep "mvp: trailing\|mvp: direct\|mvp: temporal concealed\|mvp: B_8x8\|co-located reads\|mvp: run of\|mvp: early\|mvp: port waits\|mvp: MBAFF\|mvp: flushes with" "$log" | sed "s/^mvp: /  /"
    passed=$((passed + 1))
  elif grep -qx "$id.*" dv/xfail.txt 2>/dev/null; then
    echo "$id: known issue"
  else
    echo "$id: FAILED"
    grep -m 10 "mvp:\|%Error\|Assertion" "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
