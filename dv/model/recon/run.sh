#!/bin/bash
# Reference functions and the reconstruction model against ffmpeg
set -uo pipefail
cd "$(dirname "$0")/../../.."
build="${1:-build/recon}"
mkdir -p "$build"

passed=0
failed=0

# Count one case, honoring the known-issue list
result() {
  local name=$1 ok=$2
  if [ "$ok" -eq 1 ]; then
    echo "recon: $name passed"
    passed=$((passed + 1))
  elif grep -q "^$name\b" dv/xfail.txt 2>/dev/null; then
    echo "recon: $name failed, listed as a known issue"
    known=$((${known:-0} + 1))
  else
    echo "recon: $name failed"
    failed=$((failed + 1))
  fi
}

# Known answers for the reference functions
echo "recon: building the function tests in $build"
if g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o "$build/recon_test" dv/model/recon/recon.cpp \
  dv/model/recon/ntv_recon_dpi.cpp dv/model/recon/recon_test.cpp dv/model/records.cpp \
  >"$build/build.log" 2>&1; then
  "$build/recon_test" | tee "$build/functions.log" | grep -v " pass$"
  tail -n 1 "$build/functions.log" | grep -q "^[0-9]* passed, 0 failed$"
  result recon.functions $((1 - $?))
else
  tail -n 20 "$build/build.log"
  result recon.functions 0
fi

# Whole streams: the syntax half writes the ring, this half rebuilds the pictures in POC order
model_ok=0
if [ -f dv/model/ntv_model.cpp ]; then
  sources=$(grep -L "^int main(" dv/model/*.cpp | grep -v "_test.cpp$")
  if [ -x "${NTV_MODEL:-}" ]; then
    echo "recon: using the shared reference model"
    ln -sf "$NTV_MODEL" "$build/ntv_model"
    model_ok=1
  elif echo "recon: building the reference model" && g++ -std=c++17 -O2 -Idv/model -o "$build/ntv_model" \
    -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" dv/model/ntv_model.cpp \
    $sources dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp \
    >"$build/model_build.log" 2>&1; then
    model_ok=1
  else
    tail -n 20 "$build/model_build.log"
  fi
else
  echo "recon: dv/model/ntv_model.cpp is missing, so no stream can be decoded by the model"
fi

# Streams for the prediction tools that dv/tests/cases does not reach yet, encoded here
streams="$build/streams"
mkdir -p "$streams"
encode() {
  local name=$1 source=$2 frames=$3 format=$4 params=$5
  shift 5
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "$source" -frames:v "$frames" -pix_fmt "$format" \
    -c:v libx264 -threads 1 "$@" -x264-params "threads=1:$params" -f h264 "$streams/$name.264" ||
    echo "recon: cannot encode $name"
}
echo "recon: encoding streams in $streams"
encode weighted_p "testsrc2=size=176x144:rate=25,fade=in:0:10" 12 yuv420p \
  "keyint=30:ref=3:qp=27:bframes=0:weightp=2:cabac=0" -profile:v main
encode temporal_direct "mandelbrot=size=176x144:rate=25" 12 yuv420p \
  "keyint=30:ref=3:qp=27:bframes=2:direct=temporal:cabac=0:weightb=0" -profile:v main
encode implicit_bipred "testsrc2=size=176x144:rate=25,fade=in:0:12" 12 yuv420p \
  "keyint=30:ref=2:qp=28:bframes=2:weightb=1:cabac=0" -profile:v main
encode pyramid_8x8 "testsrc2=size=176x144:rate=25" 16 yuv420p \
  "keyint=30:ref=4:qp=26:bframes=3:b-pyramid=normal:cabac=0:weightb=1:8x8dct=1" -profile:v high
encode cropped "mandelbrot=size=200x120:rate=25" 6 yuv420p \
  "keyint=30:ref=2:qp=30:bframes=1:cabac=0" -profile:v main
encode monochrome "testsrc2=size=176x144:rate=25" 6 gray \
  "keyint=30:ref=2:qp=26:bframes=0:cabac=0" -profile:v high
encode constrained_intra "mandelbrot=size=176x144:rate=25" 8 yuv420p \
  "keyint=30:ref=1:qp=26:bframes=0:cabac=0:constrained-intra=1:deblock=-2,3" -profile:v main
encode no_deblock "testsrc2=size=176x144:rate=25" 6 yuv420p \
  "keyint=30:ref=1:qp=30:bframes=0:cabac=0:no-deblock=1:chroma-qp-offset=3" -profile:v main
encode cabac_high_b "testsrc2=size=176x144:rate=25" 10 yuv420p \
  "keyint=30:ref=3:qp=24:bframes=2:cabac=1:8x8dct=1:weightb=1" -profile:v high
encode cabac_main_slices "mandelbrot=size=176x144:rate=25,fade=in:0:8" 8 yuv420p \
  "keyint=30:ref=2:qp=30:bframes=1:cabac=1:slices=3:weightp=2:direct=temporal" -profile:v main

for path in dv/tests/cases/qcif_cbp_ip.264 dv/tests/cases/qcif_main_slices.264 \
  dv/tests/cases/qcif_high_8x8_jvt.264 dv/tests/cases/qcif_high_8x8_cqm.264 \
  dv/tests/cases/concat_cqm_chroma.264 dv/tests/cases/qcif_main_refs_b.264 \
  dv/tests/cases/written_fields.264 dv/tests/cases/written_b_fields.264 \
  dv/tests/cases/written_cabac_pcm.264 dv/tests/cases/written_field_marking.264 \
  dv/tests/cases/written_paff_mixed.264 \
  dv/tests/cases/written_mbaff_far.264 dv/tests/cases/written_paff_mbaff.264 \
  dv/tests/cases/written_mbaff_weighted.264 dv/tests/cases/written_mbaff_cabac_pcm.264 \
  dv/tests/cases/written_paff_mbaff_direct.264 \
  dv/tests/cases/mbaff_cavlc_ip.264 dv/tests/cases/mbaff_cabac_ip.264 \
  dv/tests/cases/mbaff_cavlc_b_spatial.264 dv/tests/cases/mbaff_cavlc_b_temporal.264 \
  dv/tests/cases/mbaff_cabac_b_pyramid.264 dv/tests/cases/mbaff_high_cabac_b_temporal.264 \
  dv/tests/cases/mbaff_high_cavlc_8x8.264 dv/tests/cases/mbaff_constrained_intra.264 \
  dv/tests/cases/mbaff_implicit_fade.264 dv/tests/cases/mbaff_cabac_slices.264 \
  dv/tests/cases/mbaff_cavlc_slices.264 dv/tests/cases/mbaff_edges.264 \
  dv/tests/cases/mbaff_one_pair_row.264 \
  "$streams"/weighted_p.264 "$streams"/temporal_direct.264 "$streams"/implicit_bipred.264 \
  "$streams"/pyramid_8x8.264 "$streams"/cropped.264 "$streams"/monochrome.264 \
  "$streams"/constrained_intra.264 "$streams"/no_deblock.264 "$streams"/cabac_high_b.264 \
  "$streams"/cabac_main_slices.264; do
  stream=$(basename "$path" .264)
  name=recon.$stream
  work="$build/$stream"
  rm -rf "$work"
  mkdir -p "$work"
  echo "recon: running $name"
  cat >"$work/commands.txt" <<COMMANDS
OPEN ctx=2 dpb=0x8000_0000 slots=18 ibuf=0x9000_0000 ibuf_len=48M tag=1
DECODE ctx=2 file=$(realpath "$path") tag=77
FLUSH ctx=2 tag=78
CLOSE ctx=2 tag=79
COMMANDS
  if [ "$model_ok" -eq 1 ] && [ -f "$path" ] &&
    timeout 300 "$build/ntv_model" "$work/commands.txt" "$work" >"$work/model.log" 2>&1 &&
    "$build/recon_test" --play "$work/records_ctx2.bin" "$work/recon.yuv" "$work/before.yuv" \
      "$work/motion.txt" >"$work/recon.log" 2>&1; then
    coded=$(sed -n "s/^recon: coded size //p" "$work/recon.log")
    python3 dv/scripts/compare_ffmpeg.py --coded "$coded" "$path" "$work/recon.yuv" \
      >"$work/compare.log" 2>&1
    grep -E "MISMATCH|decoded frames|passed" "$work/compare.log" | cut -c1-160 | sed "s/^/recon: $stream: /"
    tail -n 1 "$work/compare.log" | grep -q "^[0-9]* passed, 0 failed$"
    ok=$((1 - $?))

    # The first picture is intra, so its pixels before deblocking match ffmpeg without the
    # filter. The second field of a pair predicts from the deblocked first field, so a stream
    # that starts with a field pair has no such picture.
    if grep -q "first picture is a field pair" "$work/recon.log"; then
      echo "recon: $stream: before deblocking: not compared, the first picture is a field pair"
    else
      python3 dv/scripts/compare_ffmpeg.py --skip-loop-filter --frames 1 --coded "$coded" "$path" \
        "$work/before.yuv" >"$work/compare_before.log" 2>&1
      grep -E "MISMATCH|cannot" "$work/compare_before.log" | cut -c1-160 |
        sed "s/^/recon: $stream: before deblocking: /"
      tail -n 1 "$work/compare_before.log" | grep -q "^1 passed, 0 failed$" || ok=0
    fi
    result "$name" "$ok"
  else
    [ "$model_ok" -eq 1 ] || echo "recon: no model was built"
    tail -n 3 "$work/model.log" "$work/recon.log" 2>/dev/null
    result "$name" 0
  fi
done

if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
