#!/bin/bash
# Build and run the top-level test cases; with --long, every clean stream of dv/tests/cases.
# CASES="id ..." runs only the named cases, and NO_BUILD=1 reuses the testbench already built.
set -uo pipefail
cd "$(dirname "$0")/../.."
long=0
if [ "${1:-}" = "--long" ]; then
  long=1
  shift
fi
build="${1:-build/top}"
jobs="${JOBS:-2}"
mkdir -p "$build"

passed=0
failed=0

# Count one case, honoring the known-issue list
result() {
  local name=$1 ok=$2
  if [ "$ok" -eq 1 ]; then
    echo "top: $name passed"
    passed=$((passed + 1))
  elif grep -q "^$name\b" dv/xfail.txt 2>/dev/null; then
    echo "top: $name failed, listed as a known issue"
    known=$((${known:-0} + 1))
  else
    echo "top: $name failed"
    failed=$((failed + 1))
  fi
}

finish() {
  if [ "${known:-0}" -gt 0 ]; then echo "${known} known issues failed as listed"; fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

# Case id, stream, seed, then plusargs
if [ "$long" -eq 1 ]; then
  cases=()
  for path in dv/tests/cases/*.264; do
    stream=$(basename "$path" .264)
    # The 1080p performance streams run under make perf
    [[ "$stream" == perf_* ]] && continue
    # Streams damaged, left unpaired or naming missing pictures on purpose end CONCEALED and are
    # compared with the model only
    case "$stream" in
      written_cabac_escape_beyond | written_unpaired_field | written_field_mmco5_second | \
        written_bad_refs | written_gap_one_ref | written_gap_mmco12 | written_gap_nonref)
        cases+=("top.long_$stream $stream 5 +test=stream +concealed")
        ;;
      *)
        cases+=("top.long_$stream $stream 5 +test=stream")
        ;;
    esac
  done
else
  cases=(
    "top.selfcheck qcif_cbp_ip 3 +test=selfcheck"
    "top.selfcheck_field qcif_cbp_ip 4 +test=selfcheck +field_layout"
    "top.qcif_ip qcif_cbp_ip 1 +test=qcif_ip"
    "top.bdelay qcif_cbp_ip 2 +test=bdelay"
    "top.enable_fetch qcif_cbp_ip 31 +test=enable_fetch"
    "top.fatal_fetch qcif_cbp_ip 32 +test=fatal_fetch"
    "top.few_slots written_scaling 6 +test=few_slots +open_slots=4"
    "top.ref_slots written_marking 7 +test=ref_slots +open_slots=5"
    "top.close_waiting written_scaling 8 +test=close_waiting"
    "top.cavlc_direct_spatial qcif_cavlc_direct_spatial 6 +test=stream"
    "top.cavlc_direct_temporal qcif_cavlc_direct_temporal 7 +test=stream"
    "top.cavlc_weight_p qcif_cavlc_weight_p 8 +test=stream"
    "top.cavlc_weight_implicit qcif_cavlc_weight_implicit 9 +test=stream"
    "top.cabac_direct_spatial qcif_cabac_direct_spatial 10 +test=stream"
    "top.cabac_direct_temporal qcif_cabac_direct_temporal 11 +test=stream"
    "top.cabac_weight_p qcif_cabac_weight_p 12 +test=stream"
    "top.cabac_weight_implicit qcif_cabac_weight_implicit 13 +test=stream"
    "top.wide_4096 wide_4096_cabac 14 +test=stream"
    "top.cabac_pcm_edges written_cabac_pcm_edges 15 +test=stream"
    "top.cabac_escape written_cabac_escape 16 +test=stream"
    "top.cabac_escape_beyond written_cabac_escape_beyond 17 +test=stream +concealed"
    "top.cabac_init written_cabac_init 18 +test=stream"
    "top.weight_b_explicit written_weight_b 20 +test=stream"
    "top.ring_wrap qcif_cbp_ip 21 +test=stream +ibuf_bytes=327680"
    "top.ring_wrap_direct qcif_cavlc_direct_spatial 22 +test=stream +ibuf_bytes=327680"
    "top.mbaff_cavlc_temporal mbaff_cavlc_b_temporal 23 +test=stream"
    "top.mbaff_cabac_temporal mbaff_high_cabac_b_temporal 24 +test=stream"
    "top.b_fields written_b_fields 25 +test=stream"
    "top.unpaired_field written_unpaired_field 26 +test=stream +concealed"
    "top.mvd_vertical_cavlc written_mvd_vertical_cavlc 41 +test=stream"
    "top.mvd_vertical_cabac written_mvd_vertical_cabac 42 +test=stream"
    "top.mvd_horizontal_cavlc written_mvd_horizontal_cavlc 43 +test=stream"
    "top.mvd_horizontal_cabac written_mvd_horizontal_cabac 44 +test=stream"
    "top.field_8x8_cavlc mbaff_field_8x8_cavlc 45 +test=stream"
    "top.field_8x8_cabac mbaff_field_8x8_cabac 46 +test=stream"
  )
fi

# CASES names the only cases to run, separated by spaces
if [ -n "${CASES:-}" ]; then
  selected=()
  for entry in "${cases[@]}"; do
    read -r name _ <<<"$entry"
    [[ " $CASES " == *" $name "* ]] && selected+=("$entry")
  done
  cases=("${selected[@]}")
fi

# Leave out the cases that TOP_SKIP names
if [ -n "${TOP_SKIP:-}" ]; then
  kept=()
  for entry in "${cases[@]}"; do
    read -r name _ <<<"$entry"
    if grep -qwF -- "$name" <<<"$TOP_SKIP"; then
      echo "top: $name is left to make long"
    else
      kept+=("$entry")
    fi
  done
  cases=("${kept[@]}")
fi

fail_all() {
  for entry in "${cases[@]}"; do
    read -r name _ <<<"$entry"
    result "$name" 0
  done
  finish
}

# The reference model, which writes the ring records and the pictures of a stream
sources=$(grep -L "^int main(" dv/model/*.cpp 2>/dev/null | grep -v "_test.cpp$")
if [ -x "${NTV_MODEL:-}" ] && [ -x "${NTV_RECON_PLAY:-}" ]; then
  echo "top: using the shared reference model"
  ln -sf "$NTV_MODEL" "$build/ntv_model"
  ln -sf "$NTV_RECON_PLAY" "$build/recon_play"
elif echo "top: building the reference model" && ! g++ -std=c++17 -O2 -Idv/model -o "$build/ntv_model" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" dv/model/ntv_model.cpp \
  $sources dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp \
  >"$build/model_build.log" 2>&1 ||
  ! g++ -std=c++17 -O2 -Idv/model -o "$build/recon_play" dv/model/recon/recon.cpp \
    dv/model/recon/ntv_recon_dpi.cpp dv/model/recon/recon_test.cpp dv/model/records.cpp \
    >>"$build/model_build.log" 2>&1; then
  tail -n 10 "$build/model_build.log"
  echo "top: model build failed"
  fail_all
fi

echo "top: building in $build"
if [ -x "${NTV_TB_TOP:-}" ]; then
  echo "top: using the shared testbench $NTV_TB_TOP"
  mkdir -p "$build/obj"
  ln -sf "$NTV_TB_TOP" "$build/obj/tb_top"
elif [ "${NO_BUILD:-0}" = 1 ] && [ -x "$build/obj/tb_top" ]; then
  echo "top: reusing $build/obj/tb_top"
elif ! verilator --binary --timing --assert -Wno-fatal -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O1 +incdir+dv/common \
  -f rtl/ntv_top.f -f rtl/ntv_check.f dv/common/ntv_axil_master_bfm.sv \
  dv/common/ntv_axi_mem_bfm.sv dv/top/ntv_tb_bus_check.sv dv/top/ntv_top_tb.sv \
  --top-module ntv_top_tb --Mdir "$build/obj" -o tb_top >"$build/build.log" 2>&1; then
  grep -E "%Error" "$build/build.log" | head -n 20
  echo "top: build failed"
  fail_all
fi

# Expected pictures of one stream: ffmpeg's decode and the model's files at the unit boundaries
prepare() {
  local stream=$1 work=$2 width=$3 height=$4
  local path="dv/tests/cases/$stream.264"
  local slot_size=$(((width + 31) / 32 * ((height + 31) / 32) * 2048 + 65536))
  mkdir -p "$work"
  [ -f "$path" ] || {
    echo "top: $path is missing"
    return 1
  }
  ffmpeg -v error -y -i "$path" -f rawvideo -pix_fmt yuv420p "$work/ffmpeg.yuv" || return 1
  cat >"$work/commands.txt" <<COMMANDS
OPEN ctx=2 dpb=0x8000_0000 slots=16 slot_size=$slot_size ibuf=0x9000_0000 ibuf_len=4M tag=1
DECODE ctx=2 file=$PWD/$path tag=77
FLUSH ctx=2 tag=78
CLOSE ctx=2 tag=79
COMMANDS
  timeout 300 "$build/ntv_model" "$work/commands.txt" "$work" >"$work/model.log" 2>&1 &&
    "$build/recon_play" --play "$work/records_ctx2.bin" "$work/recon.yuv" "$work/before.yuv" \
      "$work/motion.txt" >"$work/recon.log" 2>&1
}

declare -A prepared
for entry in "${cases[@]}"; do
  read -r name stream seed args <<<"$entry"
  work="$build/$stream"
  log="$build/$name.log"
  echo "top: running $name"
  size=$(ffprobe -v error -select_streams v:0 -show_entries stream=width,height -of csv=p=0 \
    "dv/tests/cases/$stream.264" 2>/dev/null)
  width=${size%,*}
  height=${size#*,}
  if [ -z "${prepared[$stream]:-}" ] && ! prepare "$stream" "$work" "$width" "$height"; then
    tail -n 5 "$work/model.log" 2>/dev/null
    echo "top: cannot prepare the expected pictures of $stream"
    result "$name" 0
    continue
  fi
  prepared[$stream]=1

  # The slot layout and the chroma format follow the SPS, as the interface specification says.
  # ffmpeg reports a 4:0:0 stream as 4:2:0, so its pixel format cannot tell.
  headers=$("$build/ntv_model" --headers "dv/tests/cases/$stream.264" 2>/dev/null)
  extra=()
  if grep -q "^chroma_format_idc 0$" <<<"$headers"; then
    extra+=(+monochrome)
  fi
  if grep -q "^frame_mbs_only_flag 0$" <<<"$headers"; then
    extra+=(+field_layout)
    echo "top: $name: field slot layout (frame_mbs_only_flag 0)"
  fi
  coded=$(sed -n "s/^recon: coded size //p" "$work/recon.log")
  extra+=("+coded_height=${coded#*x}")
  hooks=("+before=$work/before.yuv" "+motion=$work/motion.txt")

  # Stream cases run the model's command script, so their PIC entries must equal the model's
  [[ "$args" == *+test=stream* ]] && hooks+=("+completions=$work/completions.txt")

  # Slot images tiled by an independent script check the testbench's untiling
  if [[ "$args" == *selfcheck* ]]; then
    field=()
    [[ "$args" == *field_layout* ]] && field=(--field)
    python3 dv/top/tile_frame.py "${field[@]}" "$work/ffmpeg.yuv" "$width" "$height" 3 \
      "$build/$name.slot.bin" >/dev/null
    extra+=("+slot_image=$build/$name.slot.bin")
  fi
  timeout 900 "$build/obj/tb_top" +verilator+error+limit+100000 +verilator+rand+reset+2 \
    "+verilator+seed+$seed" $args "${extra[@]}" "+stream=dv/tests/cases/$stream.264" \
    "+ffmpeg=$work/ffmpeg.yuv" "+width=$width" "+height=$height" "+model=$work/output_ctx2.yuv" \
    "${hooks[@]}" "+ring=$work/records_ctx2.bin" >"$log" 2>&1
  grep -E "^tb_top: (ring|[0-9]|back end)" "$log" | sed "s/^/top: $name: /"
  # An assertion that fires fails the case, also when the testbench itself reports a pass
  if grep -q "RESULT: PASS" "$log" && ! grep -qE "%Error|Assertion failed" "$log"; then
    result "$name" 1
  else
    grep -E "ERROR|Assertion|%Error" "$log" | head -n 10
    result "$name" 0
  fi
done
finish
