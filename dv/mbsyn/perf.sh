#!/bin/bash
# ntv_mbsyn cycles per macroblock on CABAC streams
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/mbsyn_perf}
jobs=${JOBS:-2}
mkdir -p "$build"

fail() {
  echo "perf-mbsyn: $1" >&2
  echo "perf-mbsyn: FAILED"
  exit 1
}

for tool in verilator g++ python3 ffmpeg; do
  command -v "$tool" >/dev/null || fail "required tool $tool is missing"
done

# Build the reference model and the testbench
echo "perf-mbsyn: building the reference model"
model_sources=""
for source in dv/model/*.cpp dv/model/recon/*.cpp; do
  [ -f "$source" ] || continue
  case "$source" in *_test.cpp) continue ;; esac
  grep -q 'svdpi.h' "$source" && continue
  if [ "$(basename "$source")" = ntv_model.cpp ] || ! grep -q '^int main' "$source"; then
    model_sources="$model_sources $source"
  fi
done
mkdir -p "$build/model"
# shellcheck disable=SC2086
g++ -std=c++17 -O2 -Idv/model -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" \
  -o "$build/model/ntv_model" $model_sources >"$build/model/build.log" 2>&1 ||
  fail "reference model build failed, see $build/model/build.log"

echo "perf-mbsyn: building the testbench"
verilator --binary --timing --assert -Wno-fatal -j "$jobs" --x-initial unique --x-assign unique \
  -CFLAGS -O1 -Mdir "$build/obj" --top-module ntv_mbsyn_tb \
  -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/cabac/ntv_cabac.f -f rtl/mbsyn/ntv_mbsyn.f \
  rtl/lib/ntv_fifo_check.sv -f rtl/cabac/ntv_cabac_check.f -f rtl/mbsyn/ntv_mbsyn_check.f dv/mbsyn/ntv_mbsyn_tb.sv \
  -o ntv_mbsyn_tb >"$build/verilator.log" 2>&1 || fail "testbench build failed, see $build/verilator.log"

# Encode a stream: name, lavfi source, frame count, x264 options, profile
encode() {
  local name=$1 source=$2 frames=$3 params=$4 profile=$5
  mkdir -p "$build/$name"
  ffmpeg -hide_banner -loglevel error -nostdin -y -f lavfi -i "$source" -frames:v "$frames" \
    -c:v libx264 -threads 1 -pix_fmt yuv420p -profile:v "$profile" -x264-params "threads=1:$params" \
    -f h264 "$build/$name/stream.264"
}

# Decode with the model, build the vectors and run without stalls: name
measure() {
  local name=$1 dir="$build/$1"
  printf 'OPEN ctx=0 dpb=0x80000000 slots=18 ibuf=0x90000000 ibuf_len=48M\nDECODE ctx=0 file=%s tag=1\nFLUSH ctx=0\nCLOSE ctx=0\n' \
    "$(realpath "$dir/stream.264")" >"$dir/commands.txt"
  "$build/model/ntv_model" "$dir/commands.txt" "$dir" >"$dir/model.log" 2>&1 || fail "$name: model failed"
  python3 dv/mbsyn/make_vectors.py "$dir/stream.264" "$dir" --records "$dir/records_ctx0.bin" \
    >"$dir/vectors.log" 2>&1 || fail "$name: vectors failed, see $dir/vectors.log"
  timeout 1800 "$build/obj/ntv_mbsyn_tb" +vectors="$dir" +verilator+rand+reset+2 +verilator+seed+1 \
    +stall=0 +reader=100 +rsp_delay=1 +ring_bytes=1048576 +profile >"$dir/sim.log" 2>&1
  grep -q "^tb: PASS" "$dir/sim.log" || fail "$name: testbench did not pass, see $dir/sim.log"
  awk -v name="$name" '
    /^profile: slice type/ {
      if (NF < 10) { print "perf-mbsyn: " name ": unparsed profile line: " $0; exit 1 }
      mbs[$4] = $6; cycles[$4] = $8; residual[$4] = $10
    }
    /^profile: CABAC residual bins/ { bins = $5; bin_cycles = $7 }
    END {
      label[0] = "P"; label[1] = "B"; label[2] = "I"
      all_mbs = 0; all_cycles = 0
      for (kind = 0; kind < 3; kind++) {
        if (mbs[kind] > 0) {
          printf "perf-mbsyn: %s %s slices: %d macroblocks, %.1f cycles per macroblock (%.1f residual, %.1f other)\n",
            name, label[kind], mbs[kind], cycles[kind] / mbs[kind], residual[kind] / mbs[kind],
            (cycles[kind] - residual[kind]) / mbs[kind]
        }
        all_mbs += mbs[kind]; all_cycles += cycles[kind]
      }
      if (all_mbs == 0) { print "perf-mbsyn: " name ": no macroblocks counted"; exit 1 }
      printf "perf-mbsyn: %s all slices: %d macroblocks, %.1f cycles per macroblock\n",
        name, all_mbs, all_cycles / all_mbs
      if (mbs[0] + mbs[1] > 0) {
        printf "perf-mbsyn: %s P and B slices: %.1f cycles per macroblock (%.1f residual, %.1f other)\n",
          name, (cycles[0] + cycles[1]) / (mbs[0] + mbs[1]), (residual[0] + residual[1]) / (mbs[0] + mbs[1]),
          (cycles[0] + cycles[1] - residual[0] - residual[1]) / (mbs[0] + mbs[1])
      }
      if (bin_cycles > 0) {
        printf "perf-mbsyn: %s residual syntax: %.2f bins per cycle\n", name, bins / bin_cycles
      }
    }' "$dir/sim.log" || fail "$name: no profile in $dir/sim.log"
}

# Every picture intra at QP 16, Main profile CABAC
echo "perf-mbsyn: encoding intra_qp16"
encode intra_qp16 "testsrc2=size=176x144:rate=25" 4 "keyint=1:qp=16" main || fail "intra_qp16: encoding failed"
measure intra_qp16

# 1920x1088 High profile CABAC with B pyramid, bi-prediction and 4x4 partitions
echo "perf-mbsyn: encoding hd_b_pyramid"
encode hd_b_pyramid "testsrc2=size=1920x1088:rate=25" 9 \
  "keyint=30:ref=3:qp=26:bframes=3:b-pyramid=normal:partitions=all:8x8dct=1" high ||
  fail "hd_b_pyramid: encoding failed"
measure hd_b_pyramid

# The same with the zooming mandelbrot source, which leaves far more residual
echo "perf-mbsyn: encoding hd_b_pyramid_mandelbrot"
encode hd_b_pyramid_mandelbrot "mandelbrot=size=1920x1088:rate=25" 9 \
  "keyint=30:ref=3:qp=26:bframes=3:b-pyramid=normal:partitions=all:8x8dct=1" high ||
  fail "hd_b_pyramid_mandelbrot: encoding failed"
measure hd_b_pyramid_mandelbrot

echo "perf-mbsyn: PASSED"
