#!/bin/bash
# Reference model tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build="${1:-build/model}"
jobs="${JOBS:-2}"
mkdir -p "$build"
build=$(realpath "$build")

passed=0
failed=0

# Record one case result; a listed known issue does not fail the run
result() {
  local name=$1 ok=$2
  if [ "$ok" -eq 0 ]; then
    echo "model: $name passed"
    passed=$((passed + 1))
  elif grep -qE "^$name( |$)" dv/xfail.txt 2>/dev/null; then
    echo "model: $name failed, listed as a known issue"
    known=$((${known:-0} + 1))
  else
    echo "model: $name failed"
    failed=$((failed + 1))
  fi
}

finish() {
  if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

# Check the tools
for tool in verilator g++ ffmpeg python3 cmp; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: required tool $tool is missing"
    result model-tools 1
    finish
  fi
done

# Record layout against ntv_pkg
echo "model: building the record layout test"
if verilator --binary --timing --assert -Wno-fatal -j "$jobs" --x-initial unique --x-assign unique \
  --top-module ntv_records_tb --Mdir "$build/records" -o records_tb \
  rtl/pkg/ntv_pkg.sv dv/model/ntv_records_tb.sv dv/model/records_test.cpp dv/model/records.cpp \
  -CFLAGS "-O1 -std=c++17 -I$PWD/dv/model" >"$build/records_build.log" 2>&1; then
  "$build/records/records_tb" +verilator+rand+reset+2 +verilator+seed+1 >"$build/records.log" 2>&1
  status=$?
  grep -E "^records:|passed" "$build/records.log" | grep -v " pass$"
  grep -q "^[0-9]* passed, 0 failed" "$build/records.log" && [ "$status" -eq 0 ]
  result model-records $?
else
  tail -n 20 "$build/records_build.log"
  result model-records 1
fi

# CABAC engine
echo "model: building the CABAC engine test"
if g++ -std=c++17 -O2 -Wall -Wextra -o "$build/cabac_engine_test" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" \
  dv/model/cabac_engine_test.cpp dv/model/cabac_engine.cpp >"$build/cabac_build.log" 2>&1; then
  "$build/cabac_engine_test" >"$build/cabac.log" 2>&1
  status=$?
  grep -v " pass$" "$build/cabac.log"
  result model-cabac "$status"
else
  cat "$build/cabac_build.log"
  result model-cabac 1
fi

# The model with its reconstruction half
echo "model: building ntv_model"
if ! g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o "$build/ntv_model" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" \
  dv/model/ntv_model.cpp dv/model/context.cpp dv/model/slice_data.cpp dv/model/syntax.cpp \
  dv/model/bitstream.cpp dv/model/cavlc_tables.cpp dv/model/records.cpp dv/model/cabac_engine.cpp \
  dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp >"$build/model_build.log" 2>&1; then
  cat "$build/model_build.log"
  result model-build 1
  finish
fi
model="$build/ntv_model"

# The stream writer must reproduce its committed streams
echo "model: building the stream writer"
ok=1
if g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o "$build/ntv_stream_writer" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" \
  dv/model/stream_writer.cpp dv/model/cabac_engine.cpp dv/model/cavlc_tables.cpp >"$build/writer_build.log" 2>&1; then
  ok=0
  for kind in marking gap_poc1 cabac_pcm b_lists scaling gap_mmco5 fields b_fields field_marking \
    paff_mixed field_mmco5 field_mmco5_second paff_frame_direct mbaff_constrained_dc unpaired_field field_far \
    mbaff_far paff_mbaff mbaff_weighted mbaff_cabac_pcm paff_mbaff_direct bad_refs gap_one_ref gap_mmco12 gap_nonref \
    mvd_vertical_cavlc mvd_vertical_cabac mvd_horizontal_cavlc mvd_horizontal_cabac; do
    "$build/ntv_stream_writer" "${kind%_poc1}" "$build/written_$kind.264" &&
      cmp "$build/written_$kind.264" "dv/tests/cases/written_$kind.264" || ok=1
  done
else
  cat "$build/writer_build.log"
fi
result model-writer "$ok"

# Clean streams: headers against trace_headers, pictures against ffmpeg's decode
streams=(
  qcif_cbp_ip
  qcif_high_8x8_jvt
  qcif_high_8x8_cqm
  qcif_main_refs_b
  qcif_main_slices
  qcif_main_wp_pyramid
  gray_crop_high
  concat_cqm_chroma
  qcif_high_cavlc_qp6
  qcif_main_cabac_ip
  qcif_high_cabac_b_wp
  qcif_high_cabac_slices
  qcif_main_cabac_qp10
  written_marking
  written_gap_poc1
  written_cabac_pcm
  written_b_lists
  written_scaling
  written_gap_mmco5
  written_fields
  written_b_fields
  written_field_marking
  mbaff_cavlc_ip
  mbaff_cabac_ip
  mbaff_cavlc_b_spatial
  mbaff_cavlc_b_temporal
  mbaff_cabac_b_pyramid
  mbaff_high_cabac_b_temporal
  mbaff_high_cavlc_8x8
  mbaff_constrained_intra
  mbaff_implicit_fade
  mbaff_cabac_slices
  mbaff_cavlc_slices
  mbaff_edges
  mbaff_one_pair_row
  written_paff_mixed
  written_field_mmco5
  written_field_far
  written_paff_frame_direct
  written_mbaff_constrained_dc
  written_mbaff_far
  written_paff_mbaff
  written_mbaff_weighted
  written_mbaff_cabac_pcm
  written_paff_mbaff_direct
  written_mvd_vertical_cavlc
  written_mvd_vertical_cabac
  written_mvd_horizontal_cavlc
  written_mvd_horizontal_cabac
  mbaff_field_8x8_cavlc
  mbaff_field_8x8_cabac
)

for stream in "${streams[@]}"; do
  file="dv/tests/cases/$stream.264"
  out="$build/$stream"
  mkdir -p "$out"
  if [ ! -f "$file" ]; then
    echo "model: $file is missing"
    result "model-headers-$stream" 1
    result "model-pixels-$stream" 1
    continue
  fi

  echo "model: $stream headers"
  python3 dv/model/compare_headers.py "$model" "$file" | sed "s/^/model: $stream: /"
  result "model-headers-$stream" "${PIPESTATUS[0]}"

  echo "model: $stream pictures"
  printf 'OPEN ctx=1 dpb=0x8000_0000 slots=18 ibuf=0x9000_0000 ibuf_len=48M\nDECODE ctx=1 file=%s tag=5\nFLUSH ctx=1\nCLOSE ctx=1\n' \
    "$PWD/$file" >"$out/commands.txt"
  ok=1
  if "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1 &&
    ffmpeg -v error -i "$file" -f rawvideo -pix_fmt yuv420p -y "$out/ffmpeg.yuv"; then
    if cmp -s "$out/ffmpeg.yuv" "$out/output_ctx1.yuv" && grep -q "status=OK slices=[1-9]" "$out/completions.txt"; then
      ok=0
    else
      cmp "$out/ffmpeg.yuv" "$out/output_ctx1.yuv" 2>&1 | head -n 1 | sed "s/^/model: $stream: /"
      grep "DONE ctx=1 tag=5" "$out/completions.txt" | sed "s/^/model: $stream: /"
    fi
  else
    tail -n 5 "$out/model.log"
  fi
  result "model-pixels-$stream" "$ok"
done

# Unpaired field: ffmpeg drops the field that has no pair, while the decoder conceals its other
# parity from it. Every other picture must equal ffmpeg's, and the concealed parity repeats the
# luma lines of the decoded one.
echo "model: unpaired field"
out="$build/unpaired_field"
mkdir -p "$out"
file="dv/tests/cases/written_unpaired_field.264"
printf 'OPEN ctx=1 dpb=0x8000_0000 slots=18 ibuf=0x9000_0000 ibuf_len=48M\nDECODE ctx=1 file=%s tag=5\nFLUSH ctx=1 tag=6\nCLOSE ctx=1 tag=7\n' \
  "$PWD/$file" >"$out/commands.txt"
ok=1
if "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1 &&
  ffmpeg -v error -i "$file" -f rawvideo -pix_fmt yuv420p -y "$out/ffmpeg.yuv" &&
  grep -q "^PIC ctx=1 tag=5 slot=1 poc=4 struct=top errmb=55$" "$out/completions.txt" &&
  grep -q "^DONE ctx=1 tag=5 status=CONCEALED slices=9 bad_slices=0$" "$out/completions.txt" &&
  python3 - "$out/ffmpeg.yuv" "$out/output_ctx1.yuv" <<'CHECK'; then
import sys
size = 176 * 144 * 3 // 2
ffmpeg = open(sys.argv[1], "rb").read()
model = open(sys.argv[2], "rb").read()
frames = [model[i:i + size] for i in range(0, len(model), size)]
expected = [ffmpeg[i:i + size] for i in range(0, len(ffmpeg), size)]
unpaired = frames.pop(1)
lines = [unpaired[y * 176:(y + 1) * 176] for y in range(144)]
repeated = all(lines[y] == lines[y + 1] for y in range(0, 144, 2))
print(f"model: {len(frames)} paired pictures, {len(expected)} from ffmpeg, luma repeated {repeated}")
sys.exit(0 if frames == expected and repeated else 1)
CHECK
  ok=0
fi
result model-unpaired-field "$ok"

# MMCO 5 in a field that follows a first field of the same frame_num: the field starts a frame of
# its own (H.264 3.30), so the first field is unpaired. ffmpeg pairs the two fields instead, so
# only the pictures before them are compared with ffmpeg, and the PIC entries with the rule.
echo "model: MMCO 5 after a first field"
out="$build/field_mmco5_second"
mkdir -p "$out"
file="dv/tests/cases/written_field_mmco5_second.264"
printf 'OPEN ctx=1 dpb=0x8000_0000 slots=18 ibuf=0x9000_0000 ibuf_len=48M\nDECODE ctx=1 file=%s tag=5\nFLUSH ctx=1 tag=6\nCLOSE ctx=1 tag=7\n' \
  "$PWD/$file" >"$out/commands.txt"
cat >"$out/expected.txt" <<EXPECTED
PIC ctx=1 tag=5 slot=0 poc=0 struct=pair errmb=0
PIC ctx=1 tag=5 slot=1 poc=4 struct=pair errmb=0
PIC ctx=1 tag=5 slot=2 poc=8 struct=top errmb=55
DONE ctx=1 tag=5 status=CONCEALED slices=9 bad_slices=0
PIC ctx=1 tag=5 slot=3 poc=0 struct=pair errmb=0
PIC ctx=1 tag=5 slot=4 poc=8 struct=pair errmb=0
DONE ctx=1 tag=6 status=OK slices=0 bad_slices=0
DONE ctx=1 tag=7 status=OK slices=0 bad_slices=0
EXPECTED
ok=1
size=$((176 * 144 * 3))
if "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1 &&
  ffmpeg -v quiet -i "$file" -f rawvideo -pix_fmt yuv420p -y "$out/ffmpeg.yuv" &&
  grep -v "tag=0 " "$out/completions.txt" | diff "$out/expected.txt" - &&
  cmp -s <(head -c "$size" "$out/ffmpeg.yuv") <(head -c "$size" "$out/output_ctx1.yuv"); then
  ok=0
fi
result model-field-mmco5-second "$ok"

# Ring comparison tool: equal rings pass, one flipped coefficient bit is named
echo "model: ring comparison"
ok=1
ring="$build/qcif_main_cabac_ip/records_ctx1.bin"
if g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o "$build/ntv_ring_diff" dv/model/ring_diff.cpp dv/model/records.cpp \
  >"$build/ring_diff_build.log" 2>&1 && [ -f "$ring" ]; then
  python3 -c "import sys; d = bytearray(open(sys.argv[1], 'rb').read()); d[32 * 60 + 40] ^= 0x10; open(sys.argv[2], 'wb').write(d)" \
    "$ring" "$build/ring_flipped.bin"
  if "$build/ntv_ring_diff" "$ring" "$ring" >/dev/null &&
    ! "$build/ntv_ring_diff" "$ring" "$build/ring_flipped.bin" >"$build/ring_diff.log" &&
    grep -q "coef\[26\] expected 4:4=1, got 4:20=1" "$build/ring_diff.log"; then
    ok=0
  fi
  sed "s/^/model: /" "$build/ring_diff.log"
else
  cat "$build/ring_diff_build.log"
fi
result model-ring-diff "$ok"

# Damaged streams: every command retires, the model neither crashes nor hangs
echo "model: damaged streams"
mkdir -p "$build/damaged"
ok=0
runs=0
for stream in "${streams[@]}"; do
  for seed in 1; do
    damaged="$build/damaged/$stream.$seed.264"
    out="$build/damaged/$stream.$seed"
    mkdir -p "$out"
    python3 dv/streams/damage.py "dv/tests/cases/$stream.264" "$damaged" --seed "$seed" --rate 0.3 >/dev/null || ok=1
    printf 'OPEN ctx=0 dpb=0x8000_0000 slots=8 ibuf=0x9000_0000 ibuf_len=4M\nDECODE ctx=0 file=%s tag=1\nFLUSH ctx=0 tag=2\nCLOSE ctx=0 tag=3\n' \
      "$damaged" >"$out/commands.txt"
    runs=$((runs + 1))
    if ! timeout 60 "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1 ||
      [ "$(grep -c '^DONE' "$out/completions.txt")" -ne 4 ] ||
      ! grep -qE "^DONE ctx=0 tag=1 status=(OK|CONCEALED) " "$out/completions.txt"; then
      echo "model: damaged $stream seed $seed did not retire every command"
      ok=1
    fi
  done
done
echo "model: $runs damaged streams decoded"
result model-damaged "$ok"

# Fewest slots: three slots suffice for one reference, four refuse a stream with four references
echo "model: slot limits"
out="$build/slots"
mkdir -p "$out"
cat >"$out/commands.txt" <<COMMANDS
OPEN ctx=1 dpb=0x8000_0000 slots=3 ibuf=0x9000_0000 ibuf_len=1M
DECODE ctx=1 file=$PWD/dv/tests/cases/qcif_cbp_ip.264 tag=5
FLUSH ctx=1
OPEN ctx=2 dpb=0xA000_0000 slots=4 ibuf=0xB000_0000 ibuf_len=1M
DECODE ctx=2 file=$PWD/dv/tests/cases/qcif_main_refs_b.264 tag=6
COMMANDS
ok=1
if "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1 &&
  cmp -s "$out/output_ctx1.yuv" "$build/qcif_cbp_ip/ffmpeg.yuv" &&
  grep -q "^DONE ctx=2 tag=6 status=UNSUPPORTED slices=16 bad_slices=16" "$out/completions.txt" &&
  [ "$(grep -c '^PIC ctx=1 ' "$out/completions.txt")" -eq 15 ]; then
  ok=0
fi
result model-slots "$ok"

# Two contexts, command errors, FLUSH and CLOSE
echo "model: two contexts"
out="$build/two_contexts"
mkdir -p "$out"
cat >"$out/commands.txt" <<COMMANDS
OPEN ctx=3 dpb=0x8000_0000 slots=6 ibuf=0x9000_0000 ibuf_len=4M tag=1
OPEN ctx=7 dpb=0xA000_0000 slots=18 ibuf=0xB000_0000 ibuf_len=4M tag=2
OPEN ctx=3 dpb=0x8000_0000 slots=6 ibuf=0x9000_0000 ibuf_len=4M tag=3
DECODE ctx=3 file=$PWD/dv/tests/cases/qcif_cbp_ip.264 tag=10
DECODE ctx=7 file=$PWD/dv/tests/cases/qcif_main_refs_b.264 tag=20
DECODE ctx=3 file=$PWD/dv/tests/cases/qcif_main_slices.264 tag=11
DECODE ctx=5 file=$PWD/dv/tests/cases/qcif_cbp_ip.264 tag=30
FLUSH ctx=3 tag=12
DECODE ctx=7 file=$out/empty.264 tag=23
FLUSH ctx=7 tag=21
CLOSE ctx=3 tag=13
CLOSE ctx=7 tag=22
OPEN ctx=3 dpb=0x8000_0000 slots=3 ibuf=0x9000_0000 ibuf_len=4M tag=14
CLOSE ctx=3 tag=15
COMMANDS
: >"$out/empty.264"
ok=1
if "$model" "$out/commands.txt" "$out" >"$out/model.log" 2>&1; then
  ffmpeg -v error -i dv/tests/cases/qcif_cbp_ip.264 -f rawvideo -pix_fmt yuv420p -y "$out/a.yuv"
  ffmpeg -v error -i dv/tests/cases/qcif_main_slices.264 -f rawvideo -pix_fmt yuv420p -y "$out/b.yuv"
  ffmpeg -v error -i dv/tests/cases/qcif_main_refs_b.264 -f rawvideo -pix_fmt yuv420p -y "$out/c.yuv"
  cat "$out/a.yuv" "$out/b.yuv" >"$out/ctx3.yuv"
  grep DONE "$out/completions.txt" | sed -E 's/ slices=.*//' >"$out/done.txt"
  printf '%s\n' "DONE ctx=3 tag=1 status=OK" "DONE ctx=7 tag=2 status=OK" "DONE ctx=3 tag=3 status=BAD_COMMAND" \
    "DONE ctx=3 tag=10 status=OK" "DONE ctx=7 tag=20 status=OK" "DONE ctx=3 tag=11 status=OK" \
    "DONE ctx=5 tag=30 status=BAD_COMMAND" "DONE ctx=3 tag=12 status=OK" "DONE ctx=7 tag=23 status=OK" \
    "DONE ctx=7 tag=21 status=OK" "DONE ctx=3 tag=13 status=OK" "DONE ctx=7 tag=22 status=OK" \
    "DONE ctx=3 tag=14 status=OK" "DONE ctx=3 tag=15 status=OK" >"$out/done_expected.txt"
  if cmp -s "$out/ctx3.yuv" "$out/output_ctx3.yuv" && cmp -s "$out/c.yuv" "$out/output_ctx7.yuv" &&
    cmp -s "$out/done.txt" "$out/done_expected.txt"; then
    ok=0
  else
    diff "$out/done_expected.txt" "$out/done.txt" | sed "s/^/model: two contexts: /"
  fi
else
  tail -n 5 "$out/model.log"
fi
result model-two-contexts "$ok"

finish
