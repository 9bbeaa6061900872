#!/bin/bash
# Test streams from ffmpeg's synthetic sources and libx264
#
# The .264 files in dv/tests/cases are made by this script. Run it again only
# when a stream definition changes, then commit the new files.
set -euo pipefail
cd "$(dirname "$0")/../.."
out=dv/tests/cases
mkdir -p "$out"

command -v ffmpeg >/dev/null || { echo "streams: ffmpeg is missing" >&2; exit 1; }

# Encode one stream: name, lavfi source, frame count, x264 options, extra ffmpeg options
encode() {
  local name=$1 source=$2 frames=$3 params=$4
  shift 4
  echo "streams: $name"
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "$source" -frames:v "$frames" \
    -c:v libx264 -threads 1 -pix_fmt yuv420p "$@" -x264-params "threads=1:$params" \
    -f h264 "$out/$name.264"
}

# Custom 4x4 and 8x8 matrices for the concatenation
cqm_a="cqm4i=6,12,18,24,12,18,24,30,18,24,30,36,24,30,36,42"
cqm_a="$cqm_a:cqm4p=10,14,18,22,14,18,22,26,18,22,26,30,22,26,30,34"
cqm_b="cqm4iy=16,20,24,28,20,24,28,32,24,28,32,36,28,32,36,40"
cqm_b="$cqm_b:cqm4ic=18,18,20,20,18,20,20,22,20,20,22,22,20,22,22,24"
cqm_b="$cqm_b:cqm4p=12,16,20,24,16,20,24,28,20,24,28,32,24,28,32,36"
cqm8=$(python3 -c "print(','.join(str(8 + 2 * (i // 8) + 2 * (i % 8)) for i in range(64)))")

# First end-to-end stream: QCIF CAVLC I and P, Constrained Baseline
encode qcif_cbp_ip "testsrc2=size=176x144:rate=25" 15 \
  "keyint=30:ref=1:qp=28" -profile:v baseline

# High profile CAVLC with 8x8 transforms and the JVT matrices
encode qcif_high_8x8_jvt "mandelbrot=size=176x144:rate=25" 12 \
  "keyint=30:ref=2:qp=26:bframes=0:8x8dct=1:cqm=jvt:cabac=0" -profile:v high

# High profile CAVLC with custom 4x4 and 8x8 matrices
encode qcif_high_8x8_cqm "testsrc2=size=176x144:rate=25" 12 \
  "keyint=30:ref=2:qp=24:bframes=0:8x8dct=1:cabac=0:$cqm_a:cqm8=$cqm8" -profile:v high

# Several references and B slices
encode qcif_main_refs_b "testsrc2=size=176x144:rate=25" 16 \
  "keyint=30:ref=4:qp=27:bframes=2:b-pyramid=none:cabac=0:weightp=0" -profile:v main

# Multiple slices per picture
encode qcif_main_slices "mandelbrot=size=176x144:rate=25" 10 \
  "keyint=30:ref=2:qp=28:bframes=0:slices=4:cabac=0" -profile:v main

# Weighted prediction, B pyramid with temporal direct and implicit weights, list modification
encode qcif_main_wp_pyramid "mandelbrot=size=176x144:rate=25,fade=in:0:12" 16 \
  "keyint=30:ref=3:qp=27:bframes=3:b-pyramid=normal:direct=temporal:weightp=2:weightb=1:cabac=0" -profile:v main

# Monochrome with cropping
encode gray_crop_high "testsrc2=size=168x120:rate=25" 8 \
  "keyint=30:ref=2:qp=26:bframes=1:8x8dct=1:cabac=0" -profile:v high -pix_fmt gray

# CAVLC at QP 6: level escapes, P_8x8ref0, 8x8 transforms in B slices
encode qcif_high_cavlc_qp6 "testsrc2=size=176x144:rate=25" 6 \
  "keyint=30:ref=2:qp=6:bframes=2:8x8dct=1:cabac=0:direct=spatial" -profile:v high

# CABAC: I and P, then High with B pyramid and weights, then slices with the JVT matrices, then low QP
encode qcif_main_cabac_ip "testsrc2=size=176x144:rate=25" 10 \
  "keyint=30:ref=1:qp=28:bframes=0" -profile:v main
encode qcif_high_cabac_b_wp "mandelbrot=size=176x144:rate=25,fade=in:0:12" 16 \
  "keyint=30:ref=3:qp=26:bframes=3:b-pyramid=normal:direct=temporal:weightp=2:weightb=1:8x8dct=1" -profile:v high
encode qcif_high_cabac_slices "testsrc2=size=176x144:rate=25" 16 \
  "keyint=30:ref=4:qp=24:bframes=2:direct=spatial:8x8dct=1:cqm=jvt:slices=3" -profile:v high
encode qcif_main_cabac_qp10 "testsrc2=size=176x144:rate=25" 4 \
  "keyint=30:ref=1:qp=10:bframes=0" -profile:v main

# Two streams that both use SPS 0 and PPS 0 with other matrices and chroma QP offsets
encode concat_part_a "testsrc2=size=176x144:rate=25" 6 \
  "keyint=30:ref=1:qp=26:bframes=0:8x8dct=1:cabac=0:chroma-qp-offset=-4:$cqm_a:cqm8=$cqm8" -profile:v high
encode concat_part_b "mandelbrot=size=176x144:rate=25" 6 \
  "keyint=30:ref=1:qp=30:bframes=0:8x8dct=1:cabac=0:chroma-qp-offset=5:$cqm_b" -profile:v high
cat "$out/concat_part_a.264" "$out/concat_part_b.264" >"$out/concat_cqm_chroma.264"
rm "$out/concat_part_a.264" "$out/concat_part_b.264"

# Direct modes and weighted prediction, a few pictures each, in CAVLC and CABAC
qcif_inter="keyint=30:ref=3:qp=27:bframes=2:b-adapt=0:partitions=all:scenecut=0"
for coding in cavlc cabac; do
  if [ "$coding" = cavlc ]; then
    profile=(-profile:v main)
    entropy="cabac=0"
  else
    profile=(-profile:v high)
    entropy="cabac=1:8x8dct=1"
  fi
  encode "qcif_${coding}_direct_spatial" "mandelbrot=size=176x144:rate=25" 7 \
    "$qcif_inter:$entropy:b-pyramid=none:direct=spatial:weightb=0:weightp=0" "${profile[@]}"
  encode "qcif_${coding}_direct_temporal" "mandelbrot=size=176x144:rate=25" 7 \
    "$qcif_inter:$entropy:b-pyramid=none:direct=temporal:weightb=0:weightp=0" "${profile[@]}"
  encode "qcif_${coding}_weight_p" "testsrc2=size=176x144:rate=25,fade=in:0:8" 6 \
    "$qcif_inter:$entropy:bframes=0:weightp=2" "${profile[@]}"
  encode "qcif_${coding}_weight_implicit" "testsrc2=size=176x144:rate=25,fade=out:2:6" 8 \
    "$qcif_inter:$entropy:bframes=3:b-pyramid=normal:direct=spatial:weightb=1:weightp=0" \
    "${profile[@]}"
done

# One macroblock row band at the widest picture the specification allows
encode wide_4096_cabac "testsrc2=size=4096x48:rate=25" 3 \
  "keyint=30:ref=2:qp=28:bframes=0:8x8dct=1" -profile:v high

# Two small High profile CAVLC contexts for the ring error cases: three pictures of two slices
# each, sent again and again, and twelve pictures of one slice
encode tiny_high_cavlc_slices "testsrc2=size=48x32:rate=25,scroll=h=0.04" 3 \
  "keyint=30:ref=2:qp=26:bframes=0:8x8dct=1:cabac=0:slice-max-mbs=3" -profile:v high
encode tiny_high_cavlc_ip "testsrc=size=48x32:rate=25,scroll=h=0.03:v=0.02" 12 \
  "keyint=30:ref=2:qp=26:bframes=0:8x8dct=1:cabac=0" -profile:v high

# A larger context beside them for the fences whose last transaction fails
encode small_high_cavlc_ip "testsrc=size=96x64:rate=25,scroll=h=0.03:v=0.02" 6 \
  "keyint=30:ref=2:qp=26:bframes=0:8x8dct=1:cabac=0" -profile:v high

# Parameter set fences: context 1 sends SPS 5 and PPS 5 with one IDR picture of 3x2 macroblocks,
# eight times, with an SEI of user data between the SPS and the PPS that grows from 100 to 400
# bytes, or without it, or only the two parameter sets. The restart unit uses SPS 12 and PPS 12.
# An 8x6 macroblock IDR and P pair keeps the write port busy beside them.
encode fence_ps_source "testsrc=size=48x32:rate=25,scroll=h=0.05" 8 \
  "keyint=1:qp=26:bframes=0:8x8dct=1:cabac=0:sps-id=5" -profile:v high
encode fence_ps_restart "testsrc2=size=48x32:rate=25" 1 \
  "keyint=1:qp=26:bframes=0:8x8dct=1:cabac=0:sps-id=12" -profile:v high
encode medium_high_cavlc_ip "testsrc2=size=128x96:rate=25,scroll=h=0.02" 2 \
  "keyint=30:ref=1:qp=26:bframes=0:8x8dct=1:cabac=0" -profile:v high
python3 - "$out" <<'SPLIT'
import sys

folder = sys.argv[1]


def units_of(path):
    """NAL units of an Annex B file, each with its start code, grouped at every SPS."""
    data = open(path, "rb").read()
    starts = []
    i = data.find(b"\x00\x00\x01")
    while i >= 0:
        starts.append(i - 1 if i > 0 and data[i - 1] == 0 else i)
        i = data.find(b"\x00\x00\x01", i + 3)
    nals = [data[begin:end] for begin, end in zip(starts, starts[1:] + [len(data)])]
    groups = []
    for nal in nals:
        kind = nal[nal.index(b"\x01") + 1] & 31
        if kind == 7 or not groups:
            groups.append([])
        if kind != 6:
            groups[-1].append((kind, nal))
    return groups


# Write one user data unregistered SEI of the given payload size, free of emulation prevention
def sei(size):
    text = (b"parameter set fence " * 40)[:size - 16]
    payload = bytes(range(0x41, 0x51)) + text
    header = b"\x05" + b"\xff" * (size // 255) + bytes([size % 255])
    return b"\x00\x00\x00\x01\x06" + header + payload + b"\x80"


source = units_of(f"{folder}/fence_ps_source.264")
with_sei = bytearray()
plain = bytearray()
for number, unit in enumerate(source):
    size = 100 + 300 * number // (len(source) - 1)
    for kind, nal in unit:
        with_sei += nal
        plain += nal
        if kind == 7:
            with_sei += sei(size)
open(f"{folder}/fence_ps_sei.264", "wb").write(with_sei)
open(f"{folder}/fence_ps_plain.264", "wb").write(plain)
open(f"{folder}/fence_ps_only.264", "wb").write(b"".join(nal for kind, nal in source[0] if kind in (7, 8)))
restart = units_of(f"{folder}/fence_ps_restart.264")
open(f"{folder}/fence_ps_restart.264", "wb").write(b"".join(nal for kind, nal in restart[0]))
SPLIT
rm "$out/fence_ps_source.264"

# Performance streams: four 1080p High CABAC shards with B pyramid, implicit bi-prediction
# weights, every partition size and four references, and an all-intra stream at QP 16
perf="keyint=9:min-keyint=9:scenecut=0:bframes=3:b-adapt=0:b-pyramid=normal:ref=4:weightb=1"
perf="$perf:weightp=2:partitions=all:8x8dct=1:direct=auto:me=umh:subme=7:qp=28"
encode perf_1080_pan "mandelbrot=size=1920x1080:rate=25,scroll=h=0.003:v=0.002" 9 "$perf" \
  -profile:v high
encode perf_1080_objects "testsrc2=size=1920x1080:rate=25" 9 "$perf" -profile:v high
encode perf_1080_fade "mandelbrot=size=1920x1080:rate=25:start_scale=0.5,fade=in:0:12" 9 "$perf" \
  -profile:v high
encode perf_1080_rotate "testsrc2=size=1920x1080:rate=25,rotate=a=t*0.4:c=black,fade=out:4:8" 9 \
  "$perf" -profile:v high
encode perf_1080_intra_qp16 "mandelbrot=size=1920x1080:rate=25" 2 "keyint=1:qp=16:8x8dct=1" \
  -profile:v high

# The bit rate that level 5.2 allows at 1,958,400 macroblocks per second (300,000 kbit/s
# for High, about 153 bits per macroblock). Light noise on a moving test picture at QP 23
# gives about 144 bits per macroblock over the stream, I pictures included.
encode perf_1080_rate "testsrc2=size=1920x1080:rate=25,noise=alls=6:allf=t" 9 "$perf:qp=23" \
  -profile:v high -level 5.2

# The same settings on an interlaced, rotating picture in MBAFF. x264 turns weightp off in
# interlaced mode.
encode perf_1080_mbaff "testsrc2=size=1920x1080:rate=50,rotate=a=t*0.2:c=black,interlace=scan=tff" 9 \
  "$perf:interlaced=1" -profile:v high

# MBAFF: x264's interlaced mode picks field or frame coding per pair. An interlaced moving
# square over a progressive background gives both kinds of pairs and every mixed edge.
mix="testsrc2=s=176x144:r=25[a];testsrc=s=80x80:r=50,scroll=h=0.05:v=0.02,interlace=scan=tff[b];[a][b]overlay=48:32"
edges="testsrc=s=176x144:r=50,scroll=h=0.04:v=0.03,interlace=scan=bff[a];testsrc2=s=96x64:r=25[b];[a][b]overlay=40:40"
encode mbaff_cavlc_ip "$mix" 5 \
  "keyint=30:ref=2:qp=28:interlaced=1:cabac=0:bframes=0:weightp=0" -profile:v main
encode mbaff_cabac_ip "$mix" 5 \
  "keyint=30:ref=2:qp=30:interlaced=1:bframes=0:weightp=0" -profile:v main
encode mbaff_cavlc_b_spatial "$mix" 8 \
  "keyint=30:ref=2:qp=28:interlaced=1:cabac=0:bframes=2:b-pyramid=none:direct=spatial:weightp=0:weightb=0" -profile:v main
encode mbaff_cavlc_b_temporal "$mix" 8 \
  "keyint=30:ref=2:qp=28:interlaced=1:cabac=0:bframes=2:b-pyramid=none:direct=temporal:weightp=0:weightb=0" -profile:v main
encode mbaff_cabac_b_pyramid "$mix" 8 \
  "keyint=30:ref=3:qp=28:interlaced=1:bframes=3:b-pyramid=normal:direct=spatial:weightp=0:weightb=0" -profile:v main
encode mbaff_high_cabac_b_temporal "$mix" 8 \
  "keyint=30:ref=3:qp=28:interlaced=1:bframes=3:b-pyramid=normal:direct=temporal:weightp=0:weightb=1:8x8dct=1" -profile:v high
encode mbaff_high_cavlc_8x8 "$mix" 6 \
  "keyint=30:ref=2:qp=24:interlaced=1:bframes=1:8x8dct=1:cabac=0:weightp=0" -profile:v high
encode mbaff_constrained_intra "$mix" 6 \
  "keyint=30:ref=2:qp=26:interlaced=1:bframes=1:constrained-intra=1:weightp=0" -profile:v high
encode mbaff_implicit_fade "$mix,fade=in:0:8" 8 \
  "keyint=30:ref=3:qp=27:interlaced=1:bframes=2:weightb=1:direct=auto" -profile:v main
encode mbaff_cabac_slices "$mix" 6 \
  "keyint=30:ref=2:qp=27:interlaced=1:bframes=1:slices=3:weightp=0" -profile:v main
encode mbaff_cavlc_slices "$mix" 6 \
  "keyint=30:ref=2:qp=27:interlaced=1:bframes=1:slices=4:cabac=0:weightp=0" -profile:v main

# MBAFF field pairs with 8x8 transforms in CAVLC and CABAC: lines of the left two thirds
# alternate by 96, so x264 codes the pairs as fields, and noise at QP 4 gives a coefficient at
# every index of the 8x8 field scan
noise8="nullsrc=s=96x64:r=25,geq=lum='if(lt(X\\,64)\\,128+48*(2*mod(Y\\,2)-1)\\,128)+64*(random(1)-0.5)'"
noise8="$noise8:cb='128+32*(random(1)-0.5)':cr='128+32*(random(2)-0.5)'"
for coding in cavlc cabac; do
  entropy="cabac=0"
  [ "$coding" = cabac ] && entropy="cabac=1"
  encode "mbaff_field_8x8_$coding" "$noise8" 3 \
    "keyint=30:ref=1:qp=4:bframes=0:8x8dct=1:interlaced=1:weightp=0:$entropy" -profile:v high
done

# MBAFF corner cases: field pairs along every picture edge, and a picture one pair row high
encode mbaff_edges "$edges" 6 \
  "keyint=30:ref=2:qp=28:interlaced=1:bframes=1:weightp=0" -profile:v main
encode mbaff_one_pair_row "testsrc=s=176x32:r=50,scroll=h=0.05,interlace=scan=tff" 6 \
  "keyint=30:ref=2:qp=28:interlaced=1:bframes=1:weightp=0" -profile:v main

# Marking, long-term and POC type 1 cases from the model's own stream writer
echo "streams: building the stream writer"
mkdir -p build/model/streams
g++ -std=c++17 -O2 -Idv/model -o build/model/streams/ntv_stream_writer dv/model/stream_writer.cpp \
  dv/model/cabac_engine.cpp dv/model/cavlc_tables.cpp
build/model/streams/ntv_stream_writer marking "$out/written_marking.264"
build/model/streams/ntv_stream_writer gap "$out/written_gap_poc1.264"
build/model/streams/ntv_stream_writer cabac_pcm "$out/written_cabac_pcm.264"
build/model/streams/ntv_stream_writer b_lists "$out/written_b_lists.264"
build/model/streams/ntv_stream_writer scaling "$out/written_scaling.264"
build/model/streams/ntv_stream_writer gap_mmco5 "$out/written_gap_mmco5.264"
build/model/streams/ntv_stream_writer fields "$out/written_fields.264"
build/model/streams/ntv_stream_writer b_fields "$out/written_b_fields.264"
build/model/streams/ntv_stream_writer field_marking "$out/written_field_marking.264"
build/model/streams/ntv_stream_writer paff_mixed "$out/written_paff_mixed.264"
build/model/streams/ntv_stream_writer field_mmco5 "$out/written_field_mmco5.264"
build/model/streams/ntv_stream_writer field_mmco5_second "$out/written_field_mmco5_second.264"
build/model/streams/ntv_stream_writer unpaired_field "$out/written_unpaired_field.264"
build/model/streams/ntv_stream_writer field_far "$out/written_field_far.264"
build/model/streams/ntv_stream_writer paff_frame_direct "$out/written_paff_frame_direct.264"
build/model/streams/ntv_stream_writer mbaff_constrained_dc "$out/written_mbaff_constrained_dc.264"
build/model/streams/ntv_stream_writer mbaff_far "$out/written_mbaff_far.264"
build/model/streams/ntv_stream_writer paff_mbaff "$out/written_paff_mbaff.264"
build/model/streams/ntv_stream_writer mbaff_weighted "$out/written_mbaff_weighted.264"
build/model/streams/ntv_stream_writer mbaff_cabac_pcm "$out/written_mbaff_cabac_pcm.264"
build/model/streams/ntv_stream_writer paff_mbaff_direct "$out/written_paff_mbaff_direct.264"
build/model/streams/ntv_stream_writer bad_refs "$out/written_bad_refs.264"
build/model/streams/ntv_stream_writer gap_one_ref "$out/written_gap_one_ref.264"
build/model/streams/ntv_stream_writer gap_mmco12 "$out/written_gap_mmco12.264"
build/model/streams/ntv_stream_writer gap_nonref "$out/written_gap_nonref.264"

# CABAC corner cases, a B_8x8 stream whose windows share one cache bank, explicit B weights
for kind in cabac_pcm_edges cabac_escape cabac_escape_beyond cabac_init cache_set weight_b; do
  build/model/streams/ntv_stream_writer "$kind" "$out/written_$kind.264"
done

# Conforming mvd near twice the level's vector range, vertical and horizontal, CAVLC and CABAC
for kind in mvd_vertical_cavlc mvd_vertical_cabac mvd_horizontal_cavlc mvd_horizontal_cabac; do
  build/model/streams/ntv_stream_writer "$kind" "$out/written_$kind.264"
done

ls -l "$out"/*.264
echo "streams: done"
