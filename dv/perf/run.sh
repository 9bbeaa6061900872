#!/bin/bash
# Performance run of the target streams through the whole decoder
set -uo pipefail
cd "$(dirname "$0")/../.."
build="${1:-build/perf}"
jobs="${JOBS:-2}"
shards="${SHARDS:-4}"
latency="${READ_LATENCY:-120}"
read -r -a streams <<<"${STREAMS:-perf_1080_intra_qp16 perf_1080_pan perf_1080_objects perf_1080_fade perf_1080_rotate perf_1080_mbaff perf_1080_rate}"
mkdir -p "$build"

# Build the reference model, its reconstruction player and the testbench
echo "perf: building the reference model"
sources=$(grep -L "^int main(" dv/model/*.cpp | grep -v "_test.cpp$")
if ! g++ -std=c++17 -O2 -Idv/model -o "$build/ntv_model" \
  -DNTV_CABAC_INIT_FILE="\"$PWD/dv/model/tables/cabac_init.txt\"" dv/model/ntv_model.cpp \
  $sources dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp >"$build/model_build.log" 2>&1 ||
  ! g++ -std=c++17 -O2 -Idv/model -o "$build/recon_play" dv/model/recon/recon.cpp \
    dv/model/recon/ntv_recon_dpi.cpp dv/model/recon/recon_test.cpp dv/model/records.cpp \
    >>"$build/model_build.log" 2>&1; then
  tail -n 10 "$build/model_build.log"
  echo "perf: FAIL, the model does not build"
  exit 1
fi
echo "perf: building the testbench in $build"
if ! verilator --binary --timing --assert -Wno-fatal -j "$jobs" \
  --x-initial unique --x-assign unique -CFLAGS -O1 +incdir+dv/common \
  -f rtl/ntv_top.f -f rtl/ntv_check.f dv/common/ntv_axil_master_bfm.sv \
  dv/common/ntv_axi_mem_bfm.sv dv/top/ntv_tb_bus_check.sv dv/top/ntv_top_tb.sv \
  --top-module ntv_top_tb --Mdir "$build/obj" -o tb_top >"$build/build.log" 2>&1; then
  grep -E "%Error" "$build/build.log" | head -n 20
  echo "perf: FAIL, the testbench does not build"
  exit 1
fi

# Expected pictures, CABAC bins and reference windows of one stream
prepare() {
  local stream=$1
  local work="$build/$stream"
  local path="$PWD/dv/tests/cases/$stream.264"
  mkdir -p "$work"
  echo "perf: preparing $stream"
  ffmpeg -v error -y -i "$path" -f rawvideo -pix_fmt yuv420p "$work/ffmpeg.yuv" || return 1
  cat >"$work/commands.txt" <<COMMANDS
OPEN ctx=2 dpb=0x8000_0000 slots=16 slot_size=16M ibuf=0x9000_0000 ibuf_len=4M tag=1
DECODE ctx=2 file=$path tag=77
FLUSH ctx=2 tag=78
CLOSE ctx=2 tag=79
COMMANDS
  "$build/ntv_model" --bins "$work/commands.txt" "$work" >"$work/model.log" 2>&1 &&
    "$build/recon_play" --play "$work/records_ctx2.bin" "$work/recon.yuv" "$work/before.yuv" \
      "$work/motion.txt" >"$work/recon.log" 2>&1 &&
    python3 dv/perf/window_samples.py "$work/motion.txt" >"$work/windows.txt"
}

# One stream through ntv_top with the memory model at a fixed read latency
simulate() {
  local stream=$1
  local work="$build/$stream"
  local path="dv/tests/cases/$stream.264"
  local size width height frames coded timeout
  size=$(ffprobe -v error -select_streams v:0 -show_entries stream=width,height -of csv=p=0 "$path")
  width=${size%,*}
  height=${size#*,}
  frames=$(($(stat -c %s "$work/ffmpeg.yuv") / (width * height * 3 / 2)))
  coded=$(sed -n "s/^recon: coded size //p" "$work/recon.log")
  # Read the slot layout from the SPS, as dv/top/run.sh does
  local extra=()
  if "$build/ntv_model" --headers "$PWD/$path" 2>/dev/null | grep -q "^frame_mbs_only_flag 0$"; then
    extra+=(+field_layout)
  fi
  # Run to the end of the stream; the bound only ends a hang. CYCLES cuts a check run short.
  timeout=$((frames * (width / 16) * (${coded#*x} / 16) * 800 + 2000000))
  if [ -n "${CYCLES:-}" ]; then
    timeout=$CYCLES
    echo "perf: running $stream ($frames pictures, capped at $timeout cycles)"
  else
    echo "perf: running $stream ($frames pictures to the end, hang bound $timeout cycles)"
  fi
  "$build/obj/tb_top" +verilator+rand+reset+2 +verilator+seed+11 +test=stream +perf \
    "+read_latency=$latency" "+timeout=$timeout" "+job_cycles=$timeout" +stall=400000 "+stream=$path" \
    "+ffmpeg=$work/ffmpeg.yuv" "+width=$width" "+height=$height" "+coded_height=${coded#*x}" \
    "+model=$work/output_ctx2.yuv" "+before=$work/before.yuv" "+motion=$work/motion.txt" \
    "+ring=$work/records_ctx2.bin" "${extra[@]}" >"$work/tb.log" 2>&1
  if [ -n "${CYCLES:-}" ]; then echo "perf: capped at $CYCLES cycles" >>"$work/tb.log"; fi
  echo "perf: $stream finished: $(grep -E '^RESULT' "$work/tb.log" || echo 'no result')"
}
export -f prepare simulate
export build latency

printf "%s\n" "${streams[@]}" | xargs -P "$shards" -I{} bash -c 'prepare {} || echo "perf: cannot prepare {}"'
printf "%s\n" "${streams[@]}" | xargs -P "$shards" -I{} bash -c 'simulate {}'
python3 dv/perf/report.py "$build" "${streams[@]}"
