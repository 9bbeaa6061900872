#!/bin/bash
# Memory port unit test: build once, run every case on fixed seeds
set -u
build="${1:-build/mem}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cases="traffic guard hold reset_drain reset_mid err_report ctx_read_err ctx_write_err ctx_guard_drop wait_read wait_write"
seeds="${SEEDS:-1 2}"
jobs="${JOBS:-2}"
mkdir -p "$build"

echo "test-mem: building in $build"
if ! verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O0 \
  --Mdir "$build/obj" --top-module tb_mem -o tb_mem \
  -f "$root/rtl/ntv_pkg.f" -f "$root/rtl/ntv_if.f" -f "$root/rtl/ntv_lib.f" \
  -f "$root/rtl/mem/ntv_mem.f" -f "$root/rtl/mem/ntv_mem_check.f" "$root/rtl/lib/ntv_fifo_check.sv" \
  "$root/dv/common/ntv_axi_mem_bfm.sv" "$root/dv/mem/mem_clients.sv" "$root/dv/mem/tb_mem.sv" \
  >"$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "test-mem: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for c in $cases; do
  for s in $seeds; do
    id="mem.$c.seed$s"
    log="$build/$id.log"
    timeout 300 "$build/obj/tb_mem" +CASE="$c" +verilator+rand+reset+2 +verilator+seed+"$s" >"$log" 2>&1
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
