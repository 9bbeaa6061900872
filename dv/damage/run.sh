#!/bin/bash
# Build ntv_top and the reference model, then run damaged streams through them
set -uo pipefail
cd "$(dirname "$0")/../.."
build="${1:-build/damage}"
shift || true
jobs="${JOBS:-2}"
mkdir -p "$build"

for tool in verilator g++ ffmpeg python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "damage: required tool $tool is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

sources=$(grep -L "^int main(" dv/model/*.cpp | grep -v "_test.cpp$")
if [ -x "${NTV_MODEL:-}" ]; then
  echo "damage: using the shared reference model"
  ln -sf "$NTV_MODEL" "$build/ntv_model"
# shellcheck disable=SC2086
elif echo "damage: building the reference model" && ! g++ -std=c++17 -O2 -Idv/model -o "$build/ntv_model" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" dv/model/ntv_model.cpp \
  $sources dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp >"$build/model_build.log" 2>&1; then
  tail -n 10 "$build/model_build.log"
  echo "damage: model build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

if [ -x "${NTV_TB_TOP:-}" ]; then
  echo "damage: using the shared testbench $NTV_TB_TOP"
  mkdir -p "$build/obj"
  ln -sf "$NTV_TB_TOP" "$build/obj/tb_top"
elif echo "damage: building ntv_top in $build" && ! verilator --binary --timing --assert -Wno-fatal -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O1 +incdir+dv/common \
  -f rtl/ntv_top.f -f rtl/ntv_check.f dv/common/ntv_axil_master_bfm.sv \
  dv/common/ntv_axi_mem_bfm.sv dv/top/ntv_tb_bus_check.sv dv/top/ntv_top_tb.sv \
  --top-module ntv_top_tb --Mdir "$build/obj" -o tb_top >"$build/build.log" 2>&1; then
  grep -E "%Error" "$build/build.log" | head -n 20
  echo "damage: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

python3 dv/damage/run.py "$build" --jobs "$jobs" "$@"
