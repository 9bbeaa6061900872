#!/bin/bash
# Run every proof of formal/proofs.tsv and the simulations of the same properties
set -uo pipefail
cd "$(dirname "$0")/.."
build=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-3600}

for tool in sby yosys verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: required tool $tool is missing"
    echo "formal: FAILED"
    exit 1
  fi
done

# Copy a proof file with every file path made absolute, and the mode replaced when asked
localize() {
  local source=$1 target=$2 mode=$3 dir
  dir=$(dirname "$source")
  python3 - "$source" "$target" "$dir" "$mode" <<'PY'
import os, sys
source, target, folder, mode = sys.argv[1:]
out, in_files = [], False
for line in open(source):
    text = line.rstrip("\n")
    if mode and text.startswith("mode "):
        text = "mode " + mode
    elif text.startswith("["):
        in_files = text.strip() == "[files]"
    elif in_files and text.strip() and not text.lstrip().startswith("#"):
        words = text.split()
        path = words[-1]
        for base in (os.getcwd(), folder):
            if os.path.exists(os.path.join(base, path)):
                words[-1] = os.path.abspath(os.path.join(base, path))
                break
        else:
            sys.exit(f"formal: {source}: {path} is missing")
        if len(words) == 1:
            words.insert(0, os.path.basename(path))
        text = " ".join(words)
    out.append(text)
open(target, "w").write("\n".join(out) + "\n")
PY
}

# Run one proof and leave its verdict in the work folder
prove() {
  local id=$1 file=$2 task=$3 work="$build/$1"
  local start=$SECONDS
  rm -rf "$work" "$build/$id.sby"
  local args=() mode=""
  case "$task" in
    -) ;;
    mode:*) mode=${task#mode:} ;;
    *) args=("$task") ;;
  esac
  if ! localize "$file" "$build/$id.sby" "$mode"; then
    echo "ERROR 0" >"$build/$id.verdict"
    return
  fi
  timeout "$limit" sby -f -d "$work" "$build/$id.sby" "${args[@]}" >"$build/$id.log" 2>&1
  local status=$?
  local verdict=ERROR
  if [ "$status" -eq 124 ]; then
    verdict=TIMEOUT
  elif grep -q "DONE (PASS, rc=0)" "$build/$id.log"; then
    verdict=PASS
  elif grep -q "DONE (FAIL" "$build/$id.log"; then
    verdict=FAIL
  elif grep -q "DONE (UNKNOWN" "$build/$id.log"; then
    verdict=UNDECIDED
  fi
  echo "$verdict $((SECONDS - start))" >"$build/$id.verdict"
  echo "formal: $id $verdict"
}

# Start the proofs, a few at a time
ids=()
echo "formal: running the proofs of formal/proofs.tsv with $jobs at a time"
while IFS=$'\t' read -r id file task _; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "formal: proving $id"
  prove "$id" "$file" "$task" &
done <formal/proofs.tsv
wait

# Run the same properties as concurrent SVA in Verilator
simulate() {
  local id=$1 top=$2 pass=$3
  shift 3
  local start=$SECONDS verdict=FAIL
  echo "formal: simulating $id"
  if verilator --binary --timing --assert -Wno-fatal -j "$jobs" --x-initial unique \
    --x-assign unique "$@" --top-module "$top" --Mdir "$build/$id" -o "$top" \
    >"$build/$id.build.log" 2>&1; then
    verdict=PASS
    for seed in 1 2; do
      if ! timeout 600 "$build/$id/$top" +verilator+rand+reset+2 "+verilator+seed+$seed" \
        "+seed=$seed" >"$build/$id.s$seed.log" 2>&1 ||
        ! grep -q "$pass" "$build/$id.s$seed.log"; then
        grep -E "Assertion|%Error|fatal" "$build/$id.s$seed.log" | head -n 5
        verdict=FAIL
      fi
    done
  else
    grep -E "%Error" "$build/$id.build.log" | head -n 5
    verdict=ERROR
  fi
  echo "$verdict $((SECONDS - start))" >"$build/$id.verdict"
  echo "formal: $id $verdict"
  ids+=("$id")
}

simulate cabac_step_sva tb_cabac_step "tb_cabac_step: PASS" -f rtl/ntv_pkg.f \
  rtl/cabac/ntv_cabac_pkg.sv rtl/cabac/ntv_cabac_step.sv rtl/cabac/ntv_cabac_bypass.sv \
  formal/cabac/ntv_cabac_bin_ref.sv formal/cabac/ntv_cabac_step_formal.sv dv/cabac/tb_cabac_step.sv
simulate fifo_sva tb_ntv_fifo_formal "RESULT: PASS" rtl/lib/ntv_fifo.sv \
  formal/fifo/ntv_fifo_formal.sv formal/fifo/tb_ntv_fifo_formal.sv

# Print the table; the depth comes from the configuration that sby ran
python3 - "$build" "${ids[@]}" <<'PY'
import os, re, sys
build, ids = sys.argv[1], sys.argv[2:]
rows, failed = [], 0
for name in ids:
    verdict, seconds = "ERROR", "0"
    path = os.path.join(build, name + ".verdict")
    if os.path.exists(path):
        verdict, seconds = open(path).read().split()
    config = os.path.join(build, name, "config.sby")
    if name.endswith("_sva"):
        kind, engine, bound = "simulation", "verilator", "2 seeds"
    elif os.path.exists(config):
        text = open(config).read()
        mode = re.search(r"^mode\s+(\w+)", text, re.M)
        depth = re.search(r"^depth\s+(\d+)", text, re.M)
        engines = re.search(r"\[engines\]\s*\n([^\[]*)", text)
        kind = mode.group(1) if mode else "?"
        engine = engines.group(1).strip().splitlines()[0] if engines else "?"
        steps = depth.group(1) if depth else "20"
        if kind == "prove" and engine.startswith("abc pdr"):
            bound = "unbounded (pdr)"
        elif kind == "prove":
            bound = f"unbounded (induction, {steps} steps)"
        elif kind == "bmc":
            bound = f"bounded, {steps} cycles"
        else:
            bound = f"up to {steps} cycles"
    else:
        kind, engine, bound = "?", "?", "?"
    if verdict != "PASS":
        failed += 1
    rows.append((name, kind, engine, bound, verdict, seconds + " s"))
head = ("proof", "mode", "engine", "depth", "result", "time")
widths = [max(len(r[i]) for r in rows + [head]) for i in range(len(head))]
for row in [head] + rows:
    print("formal: " + "  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
print(f"formal: {len(rows) - failed} passed, {failed} failed or undecided")
sys.exit(1 if failed else 0)
PY
