#!/bin/bash
# Host unit test: build once, run every case on fixed seeds
set -u
build="${1:-build/host}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cases="${CASES:-regs basic bad small_rings cpl_full bus_error bus_error_late bus_error_last_read bus_error_last_write fatal_guard fatal_cmd fatal_cpl drain reset_mid regs_locked enable_wait fatal_wait}"
seeds="${SEEDS:-1 2}"
jobs="${JOBS:-2}"
mkdir -p "$build"

echo "test-host: building in $build"
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O0 \
  --Mdir "$build/obj" --top-module tb_host -o tb_host \
  +incdir+"$root/dv/common" +incdir+"$root/dv/host" \
  -f "$root/rtl/ntv_pkg.f" -f "$root/rtl/ntv_if.f" -f "$root/rtl/ntv_lib.f" \
  -f "$root/rtl/host/ntv_host.f" -f "$root/rtl/mem/ntv_mem.f" \
  -f "$root/rtl/host/ntv_host_check.f" -f "$root/rtl/mem/ntv_mem_check.f" \
  "$root/rtl/lib/ntv_fifo_check.sv" \
  "$root/dv/common/ntv_axil_master_bfm.sv" "$root/dv/common/ntv_axi_mem_bfm.sv" \
  "$root/dv/host/tb_host.sv" >"$build/build.log" 2>&1; then
  grep -E "Error" "$build/build.log" | head -30
  echo "test-host: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for c in $cases; do
  for s in $seeds; do
    id="host.$c.seed$s"
    log="$build/$id.log"
    echo "test-host: running $id"
    timeout 300 "$build/obj/tb_host" +CASE="$c" +verilator+rand+reset+2 +verilator+seed+"$s" >"$log" 2>&1
    if grep -q "^RESULT PASS" "$log"; then
      echo "PASS $id"
      passed=$((passed + 1))
    elif grep -qx "$id" <(cut -d' ' -f1 "$root/dv/xfail.txt" 2>/dev/null); then
      echo "XFAIL $id (known issue)"
      known=$((${known:-0} + 1))
    else
      echo "FAIL $id (log: $log)"
      grep -E "FAIL|Error|error" "$log" | head -5
      failed=$((failed + 1))
    fi
  done
done
if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
