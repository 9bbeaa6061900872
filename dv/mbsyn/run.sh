#!/bin/bash
# ntv_mbsyn unit test: ring bytes against the reference model's records
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/mbsyn}
jobs=${JOBS:-2}
mkdir -p "$build"

fail_setup() {
  echo "test-mbsyn: $1" >&2
  echo "0 passed, 1 failed"
  exit 1
}

# Check the tools
for tool in verilator g++ python3 ffmpeg; do
  command -v "$tool" >/dev/null || fail_setup "required tool $tool is missing"
done

# Build the reference model from its sources
echo "test-mbsyn: building the reference model"
# Every source except tests, DPI glue and the other programs' main files
model_sources=""
for source in dv/model/*.cpp dv/model/recon/*.cpp; do
  [ -f "$source" ] || continue
  case "$source" in *_test.cpp) continue ;; esac
  grep -q 'svdpi.h' "$source" && continue
  if [ "$(basename "$source")" = ntv_model.cpp ] || ! grep -q '^int main' "$source"; then
    model_sources="$model_sources $source"
  fi
done
[ -n "$model_sources" ] || fail_setup "no reference model sources in dv/model"
mkdir -p "$build/model"
if [ -x "${NTV_MODEL:-}" ]; then
  echo "test-mbsyn: using the shared reference model"
  ln -sf "$NTV_MODEL" "$build/model/ntv_model"
else
  # shellcheck disable=SC2086
  g++ -std=c++17 -O2 -Idv/model -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" \
    -o "$build/model/ntv_model" $model_sources >"$build/model/build.log" 2>&1 ||
    fail_setup "reference model build failed, see $build/model/build.log"
fi

# Build the testbench
echo "test-mbsyn: building the testbench"
verilator --binary --timing --assert -Wno-fatal --output-groups 0 -j "$jobs" --x-initial unique --x-assign unique \
  -CFLAGS -O1 -Mdir "$build/obj" --top-module ntv_mbsyn_tb \
  -f rtl/ntv_pkg.f -f rtl/ntv_if.f -f rtl/ntv_lib.f -f rtl/cabac/ntv_cabac.f -f rtl/mbsyn/ntv_mbsyn.f \
  rtl/lib/ntv_fifo_check.sv -f rtl/cabac/ntv_cabac_check.f -f rtl/mbsyn/ntv_mbsyn_check.f dv/mbsyn/ntv_mbsyn_tb.sv \
  -o ntv_mbsyn_tb >"$build/verilator.log" 2>&1 || fail_setup "testbench build failed, see $build/verilator.log"

passed=0
failed=0
xfail_ids=$(grep -v '^#' dv/xfail.txt 2>/dev/null | awk '{print $1}')

# Report one case
record() {
  local id=$1 ok=$2
  if [ "$ok" = 1 ]; then
    echo "test-mbsyn: $id passed"
    passed=$((passed + 1))
  elif echo "$xfail_ids" | grep -qx "$id"; then
    echo "test-mbsyn: $id failed (known issue in dv/xfail.txt)"
    known=$((${known:-0} + 1))
  else
    echo "test-mbsyn: $id FAILED"
    failed=$((failed + 1))
  fi
}

# Decode a stream with the model and build the vectors: case name, stream
prepare() {
  local name=$1 stream=$2 dir="$build/cases/$1"
  mkdir -p "$dir"
  printf 'OPEN ctx=0 dpb=0x80000000 slots=18 ibuf=0x90000000 ibuf_len=48M\nDECODE ctx=0 file=%s tag=1\nFLUSH ctx=0\nCLOSE ctx=0\n' \
    "$(realpath "$stream")" >"$dir/commands.txt"
  "$build/model/ntv_model" "$dir/commands.txt" "$dir" >"$dir/model.log" 2>&1 || return 1
  [ -s "$dir/records_ctx0.bin" ] || return 1
  python3 dv/mbsyn/make_vectors.py "$stream" "$dir" --records "$dir/records_ctx0.bin" >"$dir/vectors.log" 2>&1 &&
    mkdir -p "$dir/split" &&
    python3 dv/mbsyn/make_vectors.py "$stream" "$dir/split" --records "$dir/records_ctx0.bin" --split-seed 7 \
      >>"$dir/vectors.log" 2>&1
}

# Run the testbench on prepared vectors: case id, vector folder under cases, seed, extra plusargs
simulate() {
  local id=$1 name=$2 seed=$3
  shift 3
  local dir="$build/cases/$name"
  if timeout 600 "$build/obj/ntv_mbsyn_tb" +vectors="$dir" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
    >"$dir/sim_$seed.log" 2>&1 && grep -q "^tb: PASS" "$dir/sim_$seed.log"; then
    record "$id" 1
  else
    grep "ERROR" "$dir/sim_$seed.log" | head -5
    record "$id" 0
  fi
}

# Clean streams, each on two seeds: a large ring, then a small ring with a slow reader and
# data words of random sizes. MBSYN_STREAMS names a subset, every stream by default.
for stream in ${MBSYN_STREAMS:-dv/tests/cases/*.264}; do
  name=$(basename "$stream" .264)
  echo "test-mbsyn: case $name"
  if ! prepare "$name" "$stream"; then
    record "mbsyn-$name" 0
    continue
  fi
  simulate "mbsyn-$name-s1" "$name" 1
  simulate "mbsyn-$name-s2" "$name/split" 2 +ring_bytes=2048 +reader=8 +stall=40 +rsp_delay=120
done

# Another context than 0, with its own ring base
if [ -s "$build/cases/qcif_cbp_ip/ring.hex" ]; then
  echo "test-mbsyn: case context 5"
  mkdir -p "$build/cases/qcif_cbp_ip_ctx5"
  if python3 dv/mbsyn/make_vectors.py dv/tests/cases/qcif_cbp_ip.264 "$build/cases/qcif_cbp_ip_ctx5" --ctx 5 \
    --records "$build/cases/qcif_cbp_ip/records_ctx0.bin" >"$build/cases/qcif_cbp_ip_ctx5/vectors.log" 2>&1; then
    simulate mbsyn-ctx5 qcif_cbp_ip_ctx5 4 +ctx=5
  else
    record mbsyn-ctx5 0
  fi
else
  record mbsyn-ctx5 0
fi

# Two contexts of different picture formats, picture by picture in turn
two="$build/cases/two_contexts"
if [ -s "$build/cases/qcif_cbp_ip/ring.hex" ] && [ -s "$build/cases/gray_crop_high/ring.hex" ]; then
  echo "test-mbsyn: case two contexts"
  mkdir -p "$two/a" "$two/b"
  if python3 dv/mbsyn/make_vectors.py dv/tests/cases/qcif_cbp_ip.264 "$two/a" --ctx 2 \
    --records "$build/cases/qcif_cbp_ip/records_ctx0.bin" >"$two/vectors.log" 2>&1 &&
    python3 dv/mbsyn/make_vectors.py dv/tests/cases/gray_crop_high.264 "$two/b" --ctx 9 --split-seed 5 \
      --records "$build/cases/gray_crop_high/records_ctx0.bin" >>"$two/vectors.log" 2>&1 &&
    python3 dv/mbsyn/merge_vectors.py "$two/a" "$two/b" "$two" >>"$two/vectors.log" 2>&1; then
    simulate mbsyn-two-contexts two_contexts 6 +ring_bytes=4096 +reader=20
  else
    record mbsyn-two-contexts 0
  fi
else
  record mbsyn-two-contexts 0
fi

# Context reset fence and block reset in mid-traffic, then a full decode from the start
if [ -s "$build/cases/qcif_main_refs_b/ring.hex" ]; then
  for kind in fence reset; do
    for at in 2500 40000; do
      echo "test-mbsyn: case $kind at cycle $at"
      simulate "mbsyn-$kind-$at" qcif_main_refs_b "$at" +restart="$kind" +restart_at="$at" +ring_bytes=4096 +reader=15
    done
  done
else
  record mbsyn-fence 0
fi

# The same in a CABAC stream, with the engine mid-slice
if [ -s "$build/cases/qcif_high_cabac_b_wp/ring.hex" ]; then
  for kind in fence reset; do
    for at in 3000 30000; do
      echo "test-mbsyn: case $kind at cycle $at, CABAC"
      simulate "mbsyn-cabac-$kind-$at" qcif_high_cabac_b_wp "$at" +restart="$kind" +restart_at="$at" \
        +ring_bytes=4096 +reader=15
    done
  done
else
  record mbsyn-cabac-fence 0
fi

# A fence between a slice's start and its first data word, whose data words arrive afterwards and
# must all be taken, then a full decode from the start
for name in qcif_main_slices qcif_high_cabac_slices; do
  id="mbsyn-fence-first-$name"
  if [ -s "$build/cases/$name/ring.hex" ]; then
    echo "test-mbsyn: case fence before the first data word in $name"
    simulate "$id" "$name" 5 +restart=fence_first +fence_slice=1 +ring_bytes=4096 +reader=20
  else
    record "$id" 0
  fi
done

# Slice records with end_mb: at the next slice, and one macroblock short in every other slice
for name in qcif_main_slices qcif_high_cabac_slices; do
  for mode in next short; do
    id="mbsyn-end_mb-$name-$mode"
    echo "test-mbsyn: case end_mb $mode in $name"
    dir="$build/cases/end_mb_${name}_$mode"
    mkdir -p "$dir"
    if [ -s "$build/cases/$name/records_ctx0.bin" ] &&
      python3 dv/mbsyn/make_vectors.py "dv/tests/cases/$name.264" "$dir" --end-mb "$mode" \
        --records "$build/cases/$name/records_ctx0.bin" >"$dir/vectors.log" 2>&1; then
      simulate "$id" "end_mb_${name}_$mode" 7 +ring_bytes=4096 +reader=20
    else
      record "$id" 0
    fi
  done
done

# Directed streams written by dv/mbsyn/write_stream.py
# ffmpeg must decode each one without a complaint, as a check of the writer
for kind in pcm pcm_mono escape noise; do
  name="directed_$kind"
  echo "test-mbsyn: case $name"
  mkdir -p "$build/cases/$name"
  if ! python3 dv/mbsyn/write_stream.py "$kind" "$build/cases/$name/stream.264" >"$build/cases/$name/write.log" 2>&1 ||
    [ -n "$(ffmpeg -hide_banner -loglevel error -nostdin -i "$build/cases/$name/stream.264" -f null - 2>&1)" ] ||
    ! prepare "$name" "$build/cases/$name/stream.264"; then
    record "mbsyn-$name" 0
    continue
  fi
  simulate "mbsyn-$name-s1" "$name" 1
  simulate "mbsyn-$name-s3" "$name/split" 3 +ring_bytes=1024 +reader=5 +stall=50
done

# A written CABAC stream whose mvd magnitude passes 65,535 and must end the slice. ffmpeg does not
# check the mvd range, so only the model is asked.
name="directed_mvd_wrap"
echo "test-mbsyn: case $name"
mkdir -p "$build/cases/$name"
if python3 dv/mbsyn/write_stream.py mvd_wrap "$build/cases/$name/stream.264" >"$build/cases/$name/write.log" 2>&1 &&
  prepare "$name" "$build/cases/$name/stream.264" && grep -q "mvd out of range" "$build/cases/$name/model.log"; then
  simulate "mbsyn-$name-s1" "$name" 1
  simulate "mbsyn-$name-s3" "$name/split" 3 +ring_bytes=1024 +reader=5 +stall=50
else
  record "mbsyn-$name" 0
fi

# Written streams whose mvds reach about twice the level's vector limits and both ends of the mvd
# range, which every decoder must take. ffmpeg checks the writer, and the model must decode every
# macroblock.
for kind in mvd_far_cavlc mvd_far_cabac; do
  name="directed_$kind"
  echo "test-mbsyn: case $name"
  mkdir -p "$build/cases/$name"
  if ! python3 dv/mbsyn/write_stream.py "$kind" "$build/cases/$name/stream.264" >"$build/cases/$name/write.log" 2>&1 ||
    [ -n "$(ffmpeg -hide_banner -loglevel error -nostdin -i "$build/cases/$name/stream.264" -f null - 2>&1)" ] ||
    ! prepare "$name" "$build/cases/$name/stream.264" || grep -q "out of range" "$build/cases/$name/model.log"; then
    grep "out of range" "$build/cases/$name/model.log" 2>/dev/null | head -2
    record "mbsyn-$name" 0
    continue
  fi
  simulate "mbsyn-$name-s1" "$name" 1
  simulate "mbsyn-$name-s3" "$name/split" 3 +ring_bytes=1024 +reader=5 +stall=50
done

# Damaged slice data: flipped bits and slices cut short
for stream in dv/tests/cases/qcif_main_refs_b.264 dv/tests/cases/qcif_high_8x8_cqm.264 dv/tests/cases/qcif_main_slices.264 \
  dv/tests/cases/qcif_high_cabac_slices.264 dv/tests/cases/qcif_main_cabac_ip.264 \
  dv/tests/cases/mbaff_cavlc_b_spatial.264 dv/tests/cases/mbaff_cabac_b_pyramid.264; do
  base=$(basename "$stream" .264)
  for mode in flip cut; do
    seed=$([ "$mode" = flip ] && echo 1 || echo 2)
    name="damaged_${base}_$mode"
    echo "test-mbsyn: case $name"
    mkdir -p "$build/cases/$name"
    if ! python3 dv/mbsyn/damage_stream.py "$stream" "$build/cases/$name/stream.264" --mode "$mode" \
      --seed "$seed" >"$build/cases/$name/damage.log" 2>&1 || ! prepare "$name" "$build/cases/$name/stream.264"; then
      record "mbsyn-$name" 0
      continue
    fi
    simulate "mbsyn-$name" "$name" "$seed"
  done
done

# CABAC slices whose start is broken, so that ntv_cabac reports an error at its init while the
# first request of the slice waits, which must stay offered until the cancel that follows. The
# model must see both kinds of break.
for stream in dv/tests/cases/qcif_main_cabac_ip.264 dv/tests/cases/qcif_high_cabac_b_wp.264; do
  base=$(basename "$stream" .264)
  name="damaged_${base}_start"
  echo "test-mbsyn: case $name"
  mkdir -p "$build/cases/$name"
  if ! python3 dv/mbsyn/damage_stream.py "$stream" "$build/cases/$name/stream.264" --mode start --every 2 \
    >"$build/cases/$name/damage.log" 2>&1 || ! prepare "$name" "$build/cases/$name/stream.264" ||
    ! grep -q "illegal CABAC start offset after 0" "$build/cases/$name/model.log" ||
    ! grep -q "read past the end of the slice data after 0" "$build/cases/$name/model.log"; then
    record "mbsyn-$name" 0
    continue
  fi
  simulate "mbsyn-$name" "$name" 3
done

if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
