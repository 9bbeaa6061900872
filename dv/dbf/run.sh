#!/bin/bash
# Build and run the ntv_dbf unit test cases
set -uo pipefail
cd "$(dirname "$0")/../.."
build="${1:-build/dbf}"
jobs="${JOBS:-2}"
mkdir -p "$build"

echo "dbf: building in $build"

# Build the generated model without optimization: at -O1 the pixel testbenches
# take minutes to compile, and every case runs in about a second either way.
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O0 \
  -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/itq/ntv_itq.f -f rtl/dbf/ntv_dbf.f \
  -f rtl/dbf/ntv_dbf_check.f rtl/lib/ntv_fifo_check.sv \
  -Idv/dbf dv/dbf/tb_dbf.sv dv/model/recon/ntv_recon_dpi.cpp \
  --top-module tb_dbf --Mdir "$build/obj" -o tb_dbf >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "dbf: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Case id, seed, then plusargs
cases=(
  "dbf_mixed_s1 1 +pics=8"
  "dbf_mixed_s2 2 +pics=8 +ready=40"
  "dbf_mono_s3 3 +pics=2 +mono=100"
  "dbf_mixed_s4 4 +pics=4 +ready=100"
  "dbf_flush_s5 5 +pics=4 +flush_pic=1"
  "dbf_reset_s6 6 +pics=4 +reset_pic=2 +ready=50"
  "dbf_mbaff_s7 7 +pics=10 +mbaff=100"
  "dbf_mbaff_s8 8 +pics=10 +mbaff=100 +ready=100"
  "dbf_mbaff_mixed_s9 9 +pics=12 +mbaff=50 +mono=20"
  "dbf_mbaff_disable_s10 10 +pics=6 +mbaff=100 +disable=2"
  "dbf_mbaff_flush_s11 11 +pics=4 +mbaff=100 +flush_pic=1"
  "dbf_mbaff_wide_s12 12 +pics=4 +mbaff=100 +max_width=40"
  "dbf_wide_s13 13 +pics=4 +max_width=40"
  "dbf_mbaff_conceal_s14 14 +pics=10 +mbaff=100 +pair_mix=40"
  "dbf_mbaff_conceal_s15 15 +pics=10 +mbaff=100 +pair_mix=40 +ready=40"
  "dbf_w63_s16 16 +pics=6 +mbaff=50 +field=100 +width=63"
  "dbf_idle_flush_s17 17 +pics=5 +idle_flush +start_flush_pic=2 +flush_pic=3"
  "dbf_idle_flush_s18 18 +pics=5 +idle_flush +start_flush_pic=0 +mbaff=50"
  "dbf_held_flush_s19 19 +pics=4 +flush_pic=1 +hold_flush=70000 +ready=20"
  "dbf_held_flush_s20 20 +pics=4 +flush_pic=1 +hold_flush=70000 +ready=20 +mbaff=100"
)

passed=0
failed=0
for entry in "${cases[@]}"; do
  read -r name seed args <<<"$entry"
  log="$build/$name.log"
  echo "dbf: running $name"
  timeout 300 "$build/obj/tb_dbf" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" $args >"$log" 2>&1
  grep -E "^tb_dbf: cycles" "$log" | sed "s/^/dbf: $name: /"
  if grep -q "RESULT: PASS" "$log"; then
    echo "dbf: $name passed"
    passed=$((passed + 1))
  elif grep -qx "$name.*" dv/xfail.txt 2>/dev/null; then
    echo "dbf: $name failed, listed as a known issue"
    known=$((${known:-0} + 1))
  else
    grep -E "ERROR|Assertion|%Error" "$log" | head -n 10
    echo "dbf: $name failed"
    failed=$((failed + 1))
  fi
done

if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
