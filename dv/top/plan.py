#!/usr/bin/env python3
"""Multi-context top-level cases: command plans for ntv_top_tb and their expected pictures."""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "damage"))
import check  # noqa: E402

CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
STREAM_BASE = 0x2000_0000
STREAM_SPACING = 0x40_0000
IBUF_BASE = 0x6000_0000
IBUF_BYTES = 0x8_0000
DPB_BASE = 0x1_0000_0000
DPB_ALIGN = 0x100_0000
BUFFER_BASE = 0x5000_0000

# Context, stream, access units (0 for all), slots. The sixteen contexts cover CAVLC and CABAC,
# frame, PAFF and MBAFF pictures, B pyramids, weighted prediction and 4:0:0.
SIXTEEN = [
    (0, "qcif_cbp_ip", 4, 5),
    (1, "qcif_main_cabac_ip", 4, 6),
    (2, "mbaff_cabac_ip", 3, 6),
    (3, "written_fields", 4, 8),
    (4, "mbaff_cabac_b_pyramid", 5, 8),
    (5, "qcif_cabac_weight_p", 4, 6),
    (6, "gray_crop_high", 3, 6),
    (7, "qcif_cavlc_weight_p", 5, 6),
    (8, "qcif_cavlc_direct_spatial", 4, 8),
    (9, "qcif_cabac_direct_temporal", 4, 8),
    (10, "mbaff_cavlc_ip", 3, 6),
    (11, "qcif_high_8x8_cqm", 3, 6),
    (12, "qcif_main_slices", 5, 6),
    (13, "qcif_main_wp_pyramid", 5, 8),
    (14, "qcif_cabac_weight_implicit", 4, 8),
    (15, "qcif_main_refs_b", 4, 10),
]


def multi16(long_run):
    """All sixteen contexts at once, interleaved one access unit at a time."""
    contexts = [(ctx, stream, 0 if long_run else units, slots)
                for ctx, stream, units, slots in SIXTEEN]
    return {
        "contexts": contexts,
        "cmd_entries": 64,
        "cpl_entries": 8,
        "slow_driver": 3000,
        "buserr": (7, "refc_read", 3),
        "watchdog": (12, "inter", 2),
        "reopen": (5, "qcif_cavlc_direct_temporal", 0 if long_run else 4, 10),
        "restart": [7, 12],
        "expect_full": True,
    }


def ring_error(kind, response, pictures):
    """Context 1 sends its three access units again and again, each pass ending with a FLUSH,
    one unit of context 2 after each of its units. Once context 2 has output some pictures, the
    first ring record read of a picture of context 1 fails. A write error needs the back end to
    wait for the picture record, so every command retires before the second unit of the second
    pass, and the error on that unit's picture record write is answered 300 cycles late."""
    spec = {
        "contexts": [(1, "tiny_high_cavlc_slices", 0, 5), (2, "tiny_high_cavlc_ip", 0, 4)],
        "cmd_entries": 16, "cpl_entries": 32,
        "passes": (1, 4),
        "memory": (1, 30, 80),
        "record_error": (1, kind, response, 2, pictures, 300 if kind == "write" else 0),
        "hang": 100_000,
    }
    if kind == "write":
        spec["settle"] = 1201
    return spec


def fence_last_error(kind):
    """Context 1 fails during its third picture, a P picture, so that the last transaction its
    fence waits for ends with an error. From 2 macroblocks into that picture every reference read
    into its DPB, or every motion write, is answered SLVERR. Reads issued in the 4,000 cycles
    after the first error take 3,000 cycles more, and failing writes have their responses held
    back by 2,000 cycles. Once the first error response has been delivered, the driver writes a
    DECODE of context 1 that starts with parameter sets and an IDR picture, and three P pictures
    after it. Context 2 decodes one access unit after each unit of context 1."""
    client = "refc_read" if kind == "read" else "motion_write"
    late = 3000 if kind == "read" else 2000
    return {
        "contexts": [(1, "small_high_cavlc_ip", 3, 5), (2, "tiny_high_cavlc_ip", 0, 4)],
        "cmd_entries": 16, "cpl_entries": 32,
        "memory": (1, 20, 70),
        "rdelay": [(5, 199, 481)],
        "region_error": (1, client, 3, 2, late, 4000),
        "after_error": (1, "small_high_cavlc_ip", 4, 5),
        "hang": 100_000,
    }


def ps_fence(failing, error="ps_write", **extra):
    """Eight rounds in which context 1 (3x2 macroblocks, 5 slots) fails while context 2 (8x6
    macroblocks, 4 slots) decodes two pictures. A round writes a DECODE of context 2, then a
    DECODE of context 1 that starts with SPS 5 and PPS 5, and once the first error response of
    context 1 has been delivered, a DECODE with SPS 12, PPS 12 and an IDR picture and a FLUSH of
    context 1. The error is on every write into the SPS record of id 5 (ps_write), on every
    read of it (ps_read), or on one bitstream read of the failing DECODE (dma), whose burst and
    extra response delay per round the case gives."""
    spec = {
        "contexts": [(1, "fence_ps_restart", 0, 5), (2, "medium_high_cavlc_ip", 0, 4)],
        "cmd_entries": 16, "cpl_entries": 32,
        "memory": (1, 20, 100),
        "ps_rounds": (failing, 8, 5, 5),
        "ps_error": error,
        "hang": 100_000,
    }
    spec.update(extra)
    return spec


# Four 1920x1088 target-1 streams, one access unit of each in turn, for the whole decoder's
# cycles per macroblock, the context switch gaps and the prediction reads
PERF_STREAMS = ["perf_1080_pan", "perf_1080_objects", "perf_1080_rotate", "perf_1080_fade"]

CASES = {
    "perf.contexts": lambda: {
        "contexts": [(ctx, name, 0, 16) for ctx, name in enumerate(PERF_STREAMS)],
        "cmd_entries": 64, "cpl_entries": 64, "perf": True,
    },
    "top.multi16": lambda: multi16(False),
    "top.multi16_long": lambda: multi16(True),
    # A context fenced while another context runs in the front end, which then decodes on. A
    # pixel write 40 macroblocks into the third picture of context 3 fails, while the front end,
    # one or two pictures ahead through the picture queue, writes records of context 4 or 6.
    "top.fence_saved": lambda: {
        "contexts": [(3, "qcif_main_cabac_ip", 5, 6), (4, "qcif_cbp_ip", 5, 6),
                     (6, "qcif_cavlc_weight_p", 5, 6)],
        "cmd_entries": 16, "cpl_entries": 32,
        "buserr": (3, "pixel_write", 3, 40), "restart": [3], "saved": 3,
    },
    # Ring record errors of one context at the start of a picture, with another context decoding.
    # The DECERR case waits for four pictures of context 2, which puts its error on the IDR
    # picture of the third pass on seed 31.
    "top.ring_read_slverr": lambda: ring_error("read", "SLVERR", 2),
    "top.ring_read_decerr": lambda: ring_error("read", "DECERR", 4),
    "top.ring_write_slverr": lambda: ring_error("write", "SLVERR", 2),
    # A back end time-out with the context's next job already in flight: three access units of
    # a context in a row, so that the front end takes the next job of the same context
    "top.timeout_later": lambda: {
        "contexts": [(9, "qcif_main_cabac_ip", 6, 6), (10, "qcif_cbp_ip", 4, 5)],
        "cmd_entries": 32, "cpl_entries": 32,
        "watchdog": (9, "itq", 2), "restart": [9], "later_aborted": 9, "burst": 3,
    },
    # A fence whose last outstanding read, or last outstanding write, ends with an error, and a
    # DECODE with parameter sets and an IDR picture written while the fence waits
    "top.fence_last_read_error": lambda: fence_last_error("read"),
    "top.fence_last_write_error": lambda: fence_last_error("write"),
    # A fence that begins while the failing command's parameter set writes still wait for the
    # write port: with an SEI between the SPS and the PPS, without it, and with no picture
    "top.fence_ps_write_error": lambda: ps_fence("fence_ps_sei"),
    "top.fence_ps_write_plain": lambda: ps_fence("fence_ps_plain"),
    "top.fence_ps_only": lambda: ps_fence("fence_ps_only"),
    # The other windows of the same kind: a bitstream read error while the slice header of the
    # failing command waits for its parameter sets, swept over the rounds; a bitstream read error
    # at the start of the failing command while the lookahead of context 2 still reads filler
    # data through slow parameter set reads; and a parameter set read error while context 2's
    # own parameter set writes, sent just before, wait for the write port. There context 1 sends
    # SPS 5 and PPS 5 in a DECODE of their own (tag 100 * round), so that the IDR picture of the
    # failing DECODE must load them from the store.
    "top.fence_slice_header": lambda: ps_fence(
        "fence_ps_plain", "dma", dma=(1, [30 + 90 * k for k in range(8)])),
    "top.fence_lookahead_wait": lambda: ps_fence(
        "fence_ps_plain", "dma", dma=(0, [10 * k for k in range(8)]), filler=6000,
        rdelay=[(2, 150, 300)]),
    "top.fence_ps_load_wait": lambda: ps_fence("fence_ps_plain", "ps_read", busy_ps=True,
                                               split_ps=True),
    # Enable cleared in mid picture with three contexts decoding and commands queued
    "top.drain": lambda: {
        "contexts": [(1, "qcif_cbp_ip", 5, 5), (2, "qcif_main_cabac_ip", 5, 6),
                     (3, "qcif_cavlc_direct_spatial", 5, 8)],
        "cmd_entries": 8, "cpl_entries": 32,
        "drain": (2, 2),
    },
    # Fatal errors: a completion write error and a command read error, then reset and recovery
    "top.fatal_cpl": lambda: {
        "contexts": [(1, "qcif_cbp_ip", 4, 5), (2, "qcif_main_cabac_ip", 4, 6),
                     (3, "qcif_cavlc_direct_spatial", 4, 8)],
        "cmd_entries": 8, "cpl_entries": 32,
        "fatal": ("cpl", 2, 2),
    },
    "top.fatal_cmd": lambda: {
        "contexts": [(1, "qcif_cbp_ip", 4, 5), (2, "qcif_main_cabac_ip", 4, 6),
                     (3, "qcif_cavlc_direct_spatial", 4, 8)],
        "cmd_entries": 8, "cpl_entries": 32,
        "fatal": ("cmd", 2, 2),
    },
    # The front end held on one CABAC macroblock past its watchdog, and just short of it
    "top.fe_watchdog": lambda: {
        "contexts": [(4, "qcif_main_cabac_ip", 4, 6)],
        "cmd_entries": 16, "cpl_entries": 32,
        "fe_stall": (4, 1, 50, 70_000),
    },
    "top.fe_watchdog_bound": lambda: {
        "contexts": [(4, "qcif_main_cabac_ip", 4, 6)],
        "cmd_entries": 16, "cpl_entries": 32,
        "fe_stall": (4, 1, 50, 60_000),
    },
}

# Tags: context * 1000 + 100 + access unit; OPEN, FLUSH and CLOSE take 1, 2 and 3, the restart
# and the reopened stream 500 onwards, the commands written behind a first error response 600
# onwards, and the fatal recovery 700 onwards. A context sent in passes takes
# context * 1000 + 100 * pass + access unit, with 99 for the FLUSH of a pass.
TAG_RESTART = 500
TAG_BEHIND_ERROR = 600
TAG_RECOVERY = 700


def say(text):
    print(f"plan: {text}", flush=True)


def slot_bytes(width_mbs, height_mbs):
    return ((width_mbs + 1) // 2) * ((height_mbs + 1) // 2) * 2048 + 65536


def headers(model, path):
    """Frame size in macroblocks, frame_mbs_only_flag and chroma_format_idc of the first SPS."""
    text = subprocess.run([model, "--headers", path], capture_output=True, text=True,
                          check=True).stdout
    values = {}
    for name in ("pic_width_in_mbs_minus1", "pic_height_in_map_units_minus1",
                 "frame_mbs_only_flag", "chroma_format_idc"):
        found = re.search(rf"^{name} (\d+)$", text, re.M)
        values[name] = int(found.group(1)) if found else None
    if values["chroma_format_idc"] is None:
        values["chroma_format_idc"] = 1
    width_mbs = values["pic_width_in_mbs_minus1"] + 1
    height_mbs = (2 - values["frame_mbs_only_flag"]) * (values["pic_height_in_map_units_minus1"] + 1)
    return width_mbs, height_mbs, values["frame_mbs_only_flag"], values["chroma_format_idc"]


def prepare_stream(build, model, name, units, slots, perf=False):
    """Cut a stream to its first access units and make ffmpeg's and the model's pictures."""
    data = open(os.path.join(CASES_DIR, name + ".264"), "rb").read()
    _, _, ranges = check.access_units(data)
    if units and units < len(ranges):
        ranges = ranges[:units]
        data = data[:ranges[-1][1]]
    label = f"{name}_{units or 'all'}_{slots}"
    folder = os.path.join(build, label)
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, "stream.264")
    ffmpeg = os.path.join(folder, "ffmpeg.yuv")

    # Reuse the expected pictures of an earlier run of the same cut stream
    done = [ffmpeg, os.path.join(folder, "output_ctx2.yuv")]
    if perf:
        done.append(os.path.join(folder, "windows.txt"))
    reuse = os.path.exists(path) and open(path, "rb").read() == data and \
        all(os.path.exists(name) for name in done)
    if not reuse:
        with open(path, "wb") as f:
            f.write(data)
        subprocess.run(["ffmpeg", "-v", "error", "-y", "-i", path, "-f", "rawvideo", "-pix_fmt",
                        "yuv420p", ffmpeg], check=True)
    size = subprocess.run(["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
                           "stream=width,height", "-of", "csv=p=0", path],
                          capture_output=True, text=True, check=True).stdout.split()[0]
    width, height = (int(v) for v in size.split(","))
    width_mbs, height_mbs, frame_mbs_only, chroma = headers(model, path)
    with open(os.path.join(folder, "commands.txt"), "w") as f:
        f.write(f"OPEN ctx=2 dpb=0x8000_0000 slots={slots} "
                f"slot_size={slot_bytes(width_mbs, height_mbs)} ibuf=0x9000_0000 ibuf_len=4M tag=1\n")
        f.write(f"DECODE ctx=2 file={path} tag=77\nFLUSH ctx=2 tag=78\nCLOSE ctx=2 tag=79\n")
    if not reuse:
        with open(os.path.join(folder, "model.log"), "w") as log:
            subprocess.run([model, os.path.join(folder, "commands.txt"), folder], stdout=log,
                           stderr=subprocess.STDOUT, check=True, timeout=1800)
    frame_bytes = width * height * 3 // 2
    frames = os.path.getsize(ffmpeg) // frame_bytes
    model_frames = os.path.getsize(os.path.join(folder, "output_ctx2.yuv")) // frame_bytes
    if frames == 0 or frames != model_frames:
        raise RuntimeError(f"{label}: ffmpeg gives {frames} pictures, the model {model_frames}")
    if perf and not reuse:
        # Reference samples used per picture serial, from the model's motion
        play = os.environ.get("NTV_RECON_PLAY", "")
        with open(os.path.join(folder, "recon.log"), "w") as log:
            subprocess.run([play, "--play", os.path.join(folder, "records_ctx2.bin"),
                            os.path.join(folder, "recon.yuv"), os.path.join(folder, "before.yuv"),
                            os.path.join(folder, "motion.txt")], stdout=log,
                           stderr=subprocess.STDOUT, check=True, timeout=3600)
        with open(os.path.join(folder, "windows.txt"), "w") as out:
            subprocess.run([sys.executable, os.path.join(ROOT, "dv", "perf", "window_samples.py"),
                            os.path.join(folder, "motion.txt")], stdout=out, check=True)
    say(f"{label}: {len(ranges)} access units, {frames} pictures, {width}x{height}, "
        f"{width_mbs}x{height_mbs} macroblocks, frame_mbs_only {frame_mbs_only}, chroma {chroma}")
    return {"label": label, "folder": folder, "path": path, "ranges": ranges, "length": len(data),
            "width": width,
            "height": height, "width_mbs": width_mbs, "height_mbs": height_mbs,
            "field": 1 - frame_mbs_only, "mono": 1 if chroma == 0 else 0, "frames": frames,
            "ffmpeg": ffmpeg, "model": os.path.join(folder, "output_ctx2.yuv"),
            "slot_bytes": slot_bytes(width_mbs, height_mbs), "slots": slots}


def pass_commands(spec, contexts, build, open_line):
    """Bindings and commands of a case whose first context sends its stream in several passes.
    Every DECODE reads a buffer of its own, 64-byte aligned and 64 bytes apart from the next, so
    that the bitstream reads of each command can be told apart."""
    first, passes = spec["passes"]
    others = [ctx for ctx in contexts if ctx != first]
    blob = bytearray()
    lines = []

    def decode(ctx, unit, tag, status):
        start, stop = contexts[ctx]["ranges"][unit]
        address = BUFFER_BASE + len(blob)
        blob.extend(open(contexts[ctx]["path"], "rb").read()[start:stop])
        blob.extend(bytes(-len(blob) % 64 + 64))
        lines.append(f"decode {ctx} {address:#x} {stop - start} {tag} {status}")

    # Each pass of the first context is compared with its stream from the first picture on
    for number in range(passes):
        lines.append(f"bind {first} {first * 1000 + 100 * (number + 1)} {contexts[first]['id']} 2")
    for ctx in others:
        lines.append(f"bind {ctx} {ctx * 1000} {contexts[ctx]['id']} 1")
    for ctx, info in contexts.items():
        lines.append(open_line(ctx, info, ctx * 1000 + 1))

    # One unit of every other context after each unit of the first, and a FLUSH after each pass
    pending = {ctx: list(range(len(contexts[ctx]["ranges"]))) for ctx in others}
    for number in range(passes):
        base = first * 1000 + 100 * (number + 1)
        for unit in range(len(contexts[first]["ranges"])):
            decode(first, unit, base + unit, "ANY")
            for ctx in others:
                if pending[ctx]:
                    other_unit = pending[ctx].pop(0)
                    decode(ctx, other_unit, ctx * 1000 + 100 + other_unit, "OK")
        lines.append(f"flush {first} {base + 99} ANY")
    for ctx in others:
        for unit in pending[ctx]:
            decode(ctx, unit, ctx * 1000 + 100 + unit, "OK")
        lines.append(f"flush {ctx} {ctx * 1000 + 2} OK")
        lines.append(f"close {ctx} {ctx * 1000 + 3} OK")
    lines.append(f"close {first} {first * 1000 + 3} OK")

    path = os.path.join(build, "buffers.bin")
    with open(path, "wb") as f:
        f.write(blob)
    return [f"load {path} {BUFFER_BASE:#x}"] + lines


def after_error_commands(spec, contexts, restart):
    """Commands of a failing DPB region: the first context's units, each followed by one unit of
    the other context, then, once the first error response has been delivered, the restart
    stream's units interleaved in the same way, FLUSH and CLOSE."""
    first = spec["region_error"][0]
    other = [ctx for ctx in contexts if ctx != first][0]
    pending = list(range(len(contexts[other]["ranges"])))
    lines = []

    def decode(ctx, info, unit, tag, status):
        start, stop = info["ranges"][unit]
        lines.append(f"decode {ctx} {info['address'] + start:#x} {stop - start} {tag} {status}")

    def other_unit():
        if pending:
            unit = pending.pop(0)
            decode(other, contexts[other], unit, other * 1000 + 100 + unit, "OK")

    # The last unit before the wait is the picture that fails
    units = len(contexts[first]["ranges"])
    for unit in range(units):
        decode(first, contexts[first], unit, first * 1000 + 100 + unit,
               "BUS_ERROR" if unit == units - 1 else "OK")
        other_unit()
    lines.append("wait_error")
    for unit in range(len(restart["ranges"])):
        decode(first, restart, unit, first * 1000 + TAG_BEHIND_ERROR + unit, "OK")
        other_unit()
    while pending:
        other_unit()
    lines.append(f"flush {other} {other * 1000 + 2} OK")
    lines.append(f"close {other} {other * 1000 + 3} OK")
    lines.append(f"flush {first} {first * 1000 + 5} OK")
    lines.append(f"close {first} {first * 1000 + 3} OK")
    return lines


def ps_round_commands(spec, contexts, build, open_line):
    """Bindings and commands of the parameter set fence rounds. The failing access units are
    loaded as one buffer, and round r decodes unit r - 1 (the only unit when there is one).
    Context 1 takes tags 100 * r + 1 to 3, context 2 tag 2000 + r."""
    failing, rounds, sps_id, pps_id = spec["ps_rounds"]
    data = open(os.path.join(CASES_DIR, failing + ".264"), "rb").read()
    _, _, ranges = check.access_units(data)
    fenced, other = 1, 2
    restart, busy = contexts[fenced], contexts[other]

    # Context 2's buffer, with a filler data NAL unit after it, and its parameter sets alone
    busy_address, busy_length = busy["address"], busy["length"]
    blob = bytearray(data)
    blob.extend(bytes(-len(blob) % 64 + 64))
    if spec.get("filler"):
        stream = open(busy["path"], "rb").read()
        busy_address, busy_length = BUFFER_BASE + len(blob), len(stream) + spec["filler"] + 6
        blob.extend(stream + b"\x00\x00\x01\x0c" + b"\xff" * spec["filler"] + b"\x80\x00")
        blob.extend(bytes(-len(blob) % 64 + 64))
    ps_address = ps_length = 0
    if spec.get("busy_ps"):
        stream = open(busy["path"], "rb").read()
        nals, units, _ = check.access_units(stream)
        first_other = next(nal for nal in units[0] if nal.type not in (7, 8))
        ps_address, ps_length = BUFFER_BASE + len(blob), first_other.begin - 3
        blob.extend(stream[:ps_length])
        blob.extend(bytes(-len(blob) % 64 + 64))
    path = os.path.join(build, "buffers.bin")
    with open(path, "wb") as f:
        f.write(blob)

    ibuf = IBUF_BASE + fenced * IBUF_BYTES
    sps = ibuf + sps_id * 2048
    pps = ibuf + 0x1_0000 + pps_id * 512
    lines = [f"load {path} {BUFFER_BASE:#x}", "write_memory 0 100"]
    if spec["ps_error"] == "ps_write":
        lines.append(f"error_range write 1 {sps:#x} {sps + 2047:#x}")
    elif spec["ps_error"] == "ps_read":
        lines.append(f"error_range read 2 {sps:#x} {sps + 2047:#x}")
    for entry in spec.get("rdelay", []):
        lines.append("rdelay " + " ".join(str(value) for value in entry))
    lines.extend([f"stale {sps:#x} {sps + 2047:#x}", f"stale {pps:#x} {pps + 511:#x}"])
    for number in range(1, rounds + 1):
        lines.append(f"bind {fenced} {100 * number + 1} {restart['id']} 3")
        lines.append(f"bind {fenced} {100 * number + 2} {restart['id']} 1")
        lines.append(f"bind {other} {2000 + number} {busy['id']} 1")
    for ctx, info in contexts.items():
        lines.append(open_line(ctx, info, ctx))
    for number in range(1, rounds + 1):
        start, stop = ranges[min(number, len(ranges)) - 1]
        lines.append(f"round {number} {fenced} 60 75 70 100")
        lines.append(f"round_buffer {BUFFER_BASE + start:#x} {BUFFER_BASE + stop:#x}")
        lines.append(f"decode {other} {busy_address:#x} {busy_length} {2000 + number} OK")
        if ps_length:
            lines.append(f"decode {other} {ps_address:#x} {ps_length} {2100 + number} OK")
        if spec.get("split_ps"):
            nals, units, _ = check.access_units(data[start:stop])
            slice_begin = start + next(nal for nal in units[0] if nal.vcl).begin - 3
            lines.insert(-1 if not ps_length else -2,
                         f"decode {fenced} {BUFFER_BASE + start:#x} {slice_begin - start} "
                         f"{100 * number} OK")
            start = slice_begin
        if spec["ps_error"] == "dma":
            burst, delays = spec["dma"]
            word = (BUFFER_BASE + start) // 64 * 64 + 64 * burst
            lines.append(f"dma_error {word:#x} {delays[number - 1]}")
        lines.append(f"decode {fenced} {BUFFER_BASE + start:#x} {stop - start} {100 * number + 1} "
                     "BUS_ERROR")
        lines.append("wait_round_error")
        lines.append(f"decode {fenced} {restart['address']:#x} {restart['length']} "
                     f"{100 * number + 2} OK")
        lines.append(f"flush {fenced} {100 * number + 3} OK")
        lines.append("round_end")
    lines.append(f"flush {other} 2900 OK")
    lines.append(f"close {other} 2901 OK")
    lines.append(f"close {fenced} 1900 OK")
    return lines


def write_plan(case, build, model):
    """Write the plan file of one case: streams, bindings, events and commands in ring order."""
    spec = CASES[case]()
    streams = []
    lines = []
    address = STREAM_BASE

    def add_stream(name, units, slots):
        nonlocal address
        info = prepare_stream(build, model, name, units, slots, spec.get("perf", False))
        info["id"] = len(streams)
        info["address"] = address
        address += STREAM_SPACING
        streams.append(info)
        lines.append(f"stream {info['id']} {info['path']} {info['address']:#x} {info['width']} "
                     f"{info['height']} {info['width_mbs']} {info['height_mbs']} {info['mono']} "
                     f"{info['field']} {info['frames']} {info['ffmpeg']} {info['model']}")
        return info

    lines.append(f"rings {spec['cmd_entries']} {spec['cpl_entries']} {spec.get('slow_driver', 0)}")
    contexts = {}
    for ctx, name, units, slots in spec["contexts"]:
        contexts[ctx] = add_stream(name, units, slots)
    restart = None
    if "after_error" in spec:
        restart = add_stream(*spec["after_error"][1:])
    reopen = None
    if "reopen" in spec:
        ctx, name, units, slots = spec["reopen"]
        reopen = (ctx, add_stream(name, units, slots))

    # DPBs of equal spacing, large enough for the largest one of the case
    largest = max(info["slots"] * info["slot_bytes"] for info in streams)
    spacing = (largest + DPB_ALIGN - 1) // DPB_ALIGN * DPB_ALIGN

    def dpb_of(ctx):
        return DPB_BASE + ctx * spacing

    def ibuf_of(ctx):
        return IBUF_BASE + ctx * IBUF_BYTES

    def open_line(ctx, info, tag):
        return (f"open {ctx} {dpb_of(ctx):#x} {info['slots']} {info['slot_bytes']} {ibuf_of(ctx):#x} "
                f"{IBUF_BYTES} {tag} OK")

    # Events: the fault or the drain, armed from the test sequence
    fenced = set()
    if "buserr" in spec:
        ctx, client, serial, delay = (spec["buserr"] + (1,))[:4]
        fenced.add(ctx)
        lines.append(f"buserr {ctx} {client} {serial} {delay}")
    if "watchdog" in spec:
        ctx, stage, serial = spec["watchdog"]
        fenced.add(ctx)
        lines.append(f"watchdog {ctx} {stage} {serial}")
    if "saved" in spec:
        lines.append(f"expect_saved {spec['saved']}")
    for client, cycles in spec.get("bdelay", []):
        lines.append(f"bdelay {client} {cycles}")
    for entry in spec.get("rdelay", []):
        lines.append("rdelay " + " ".join(str(value) for value in entry))
    if "later_aborted" in spec:
        lines.append(f"expect_later_aborted {spec['later_aborted']}")
    if "drain" in spec:
        ctx, serial = spec["drain"]
        lines.append(f"drain {ctx} {serial}")
    if "fatal" in spec:
        kind, ctx, serial = spec["fatal"]
        lines.append(f"fatal {kind} {ctx} {serial}")
    if "fe_stall" in spec:
        ctx, unit, mb, cycles = spec["fe_stall"]
        lines.append(f"fe_stall {ctx} {ctx * 1000 + 100 + unit} {mb} {cycles}")
    if spec.get("expect_full"):
        lines.append("expect_full")
    if "memory" in spec:
        lines.append("memory {} {} {}".format(*spec["memory"]))
    if "record_error" in spec:
        lines.append("record_error {} {} {} {} {} {}".format(*spec["record_error"]))
    if "hang" in spec:
        lines.append(f"hang {spec['hang']}")
    if "settle" in spec:
        lines.append(f"settle {spec['settle']}")
    if "region_error" in spec:
        lines.append("region_error {} {} {} {} {} {} ".format(*spec["region_error"]) +
                     f"{spec['region_error'][0] * 1000 + TAG_BEHIND_ERROR}")

    if "ps_rounds" in spec:
        lines.extend(ps_round_commands(spec, contexts, build, open_line))
        lines.append("expect_idle")
        lines.append("end")
        return finish_plan(case, build, spec, lines, contexts, streams)

    if "passes" in spec:
        lines.extend(pass_commands(spec, contexts, build, open_line))
        lines.append("expect_idle")
        lines.append("end")
        return finish_plan(case, build, spec, lines, contexts, streams)

    if restart:
        # Before the fence the failing context may output a prefix of its stream, and after it
        # every picture of the restart stream
        first = spec["region_error"][0]
        for ctx, info in contexts.items():
            lines.append(f"bind {ctx} {ctx * 1000} {info['id']} {0 if ctx == first else 1}")
        lines.append(f"bind {first} {first * 1000 + TAG_BEHIND_ERROR} {restart['id']} 1")
        for ctx, info in contexts.items():
            lines.append(open_line(ctx, info, ctx * 1000 + 1))
        lines.extend(after_error_commands(spec, contexts, restart))
        lines.append("expect_idle")
        lines.append("end")
        return finish_plan(case, build, spec, lines, contexts, streams)

    # Bindings: the PIC entries of a context from a tag on are compared with a stream from its
    # first picture. A fenced context outputs a prefix of its pictures before the fence.
    for ctx, info in contexts.items():
        whole = 0 if ctx in fenced or "fatal" in spec else 1
        lines.append(f"bind {ctx} {ctx * 1000} {info['id']} {whole}")
        if ctx in spec.get("restart", []):
            lines.append(f"bind {ctx} {ctx * 1000 + TAG_RESTART} {info['id']} 1")
    if reopen:
        lines.append(f"bind {reopen[0]} {reopen[0] * 1000 + TAG_RESTART} {reopen[1]['id']} 1")
    if "fatal" in spec:
        for ctx, info in contexts.items():
            lines.append(f"bind {ctx} {ctx * 1000 + TAG_RECOVERY} {info['id']} 1")

    # Commands in ring order: every OPEN, then one access unit of each context in turn, with
    # FLUSH and CLOSE as soon as a context has sent its last unit
    for ctx, info in contexts.items():
        lines.append(open_line(ctx, info, ctx * 1000 + 1))
    pending = {ctx: list(enumerate(info["ranges"])) for ctx, info in contexts.items()}
    stall_status = {}
    if "fe_stall" in spec:
        ctx, unit, _, cycles = spec["fe_stall"]
        stall_status[(ctx, unit)] = "CONCEALED" if cycles > 65536 else "OK"
    burst = spec.get("burst", 1)
    while any(pending.values()):
        for ctx in [c for c in contexts for _ in range(burst)]:
            if not pending[ctx]:
                continue
            unit, (start, stop) = pending[ctx].pop(0)
            info = contexts[ctx]
            status = "ANY" if ctx in fenced or "fatal" in spec else stall_status.get((ctx, unit), "OK")
            if "fe_stall" in spec and status == "OK" and unit > spec["fe_stall"][1] and \
                    spec["fe_stall"][3] > 65536:
                status = "ANY"
            lines.append(f"decode {ctx} {info['address'] + start:#x} {stop - start} "
                         f"{ctx * 1000 + 100 + unit} {status}")
            if not pending[ctx]:
                final = "ANY" if ctx in fenced or "fatal" in spec else "OK"
                lines.append(f"flush {ctx} {ctx * 1000 + 2} {final}")
                if reopen and ctx == reopen[0]:
                    other = reopen[1]
                    lines.append(f"close {ctx} {ctx * 1000 + 3} OK")
                    lines.append(open_line(ctx, other, ctx * 1000 + 4))
                    lines.append(f"decode {ctx} {other['address']:#x} {other['length']} "
                                 f"{ctx * 1000 + TAG_RESTART} OK")
                    lines.append(f"flush {ctx} {ctx * 1000 + 5} OK")
                    lines.append(f"close {ctx} {ctx * 1000 + 6} OK")
                elif ctx in spec.get("restart", []):
                    # Decode the whole stream again without CLOSE and OPEN
                    lines.append(f"decode {ctx} {info['address']:#x} {info['length']} "
                                 f"{ctx * 1000 + TAG_RESTART} OK")
                    lines.append(f"flush {ctx} {ctx * 1000 + 5} OK")
                    lines.append(f"close {ctx} {ctx * 1000 + 3} OK")
                else:
                    lines.append(f"close {ctx} {ctx * 1000 + 3} {final}")

    # After a fatal error and the reset, every context decodes its whole stream again
    if "fatal" in spec:
        lines.append("recover")
        for ctx, info in contexts.items():
            lines.append(open_line(ctx, info, ctx * 1000 + TAG_RECOVERY + 1))
            lines.append(f"decode {ctx} {info['address']:#x} {info['length']} "
                         f"{ctx * 1000 + TAG_RECOVERY} OK")
            lines.append(f"flush {ctx} {ctx * 1000 + TAG_RECOVERY + 2} OK")
            lines.append(f"close {ctx} {ctx * 1000 + TAG_RECOVERY + 3} OK")
    lines.append("end")
    return finish_plan(case, build, spec, lines, contexts, streams)


def finish_plan(case, build, spec, lines, contexts, streams):
    """Write the plan file; returns its path, the macroblocks of every stream and the windows."""
    plan = os.path.join(build, "plan.txt")
    with open(plan, "w") as f:
        f.write("\n".join(lines) + "\n")
    commands = sum(1 for line in lines if line.split()[0] in ("open", "decode", "flush", "close"))
    say(f"{case}: {len(contexts)} contexts, {commands} commands, plan in {plan}")
    total_mbs = sum(s["width_mbs"] * s["height_mbs"] * s["frames"] for s in streams)
    windows = {}
    if spec.get("perf"):
        for ctx, info in contexts.items():
            for line in open(os.path.join(info["folder"], "windows.txt")):
                fields = line.split()
                windows[(ctx, int(fields[1]))] = int(fields[3])
    return plan, total_mbs, windows


def perf_report(case, text, windows):
    """Prediction reads over the samples used, over the back end pictures that finished."""
    read_bytes = used = pictures = 0
    for found in re.finditer(r"^perf: contexts: picture ctx=(\d+) serial=(\d+) cycles=\d+ "
                             r"refc_bytes=(\d+) end=\d+$", text, re.M):
        key = (int(found.group(1)), int(found.group(2)))
        if key in windows:
            read_bytes += int(found.group(3))
            used += windows[key]
            pictures += 1
    for line in re.findall(r"^perf: contexts: (?:whole|back end \d+ switches).*$", text, re.M)[-2:]:
        say(f"{case}: {line[len('perf: contexts: '):]}")
    ok = True
    if used:
        say(f"{case}: prediction reads {read_bytes} bytes for {used} samples used over "
            f"{pictures} finished pictures, {read_bytes / used:.2f} bytes per sample")
        if read_bytes / used >= 2.5:
            say(f"{case}: prediction reads miss the target of 2.5")
            ok = False
    else:
        say(f"{case}: no finished inter picture, so no prediction read figure")
        ok = False
    whole = re.findall(r"^perf: contexts: whole decoder \d+ cycles for \d+ macroblocks, "
                       r"([\d.]+) cycles per macroblock$", text, re.M)
    if not whole:
        say(f"{case}: no whole-decoder figure")
        ok = False
    elif float(whole[-1]) > 163:
        say(f"{case}: the whole decoder misses the target of 163 cycles per macroblock")
        ok = False
    return ok


def known_issue(case):
    path = os.path.join(ROOT, "dv", "xfail.txt")
    return any(line.split()[0] == case for line in open(path) if line.strip() and
               not line.startswith("#"))


def run_case(case, build, model, tb, seed):
    """Prepare and run one case; returns 1 for a pass."""
    folder = os.path.join(build, case)
    os.makedirs(folder, exist_ok=True)
    say(f"running {case}")
    spec = CASES[case]()
    try:
        plan, total_mbs, windows = write_plan(case, folder, model)
    except (RuntimeError, subprocess.CalledProcessError, subprocess.TimeoutExpired, OSError) as exc:
        say(f"{case}: cannot prepare the plan: {exc}")
        return 0
    # Bound the run by the macroblocks of every stream plus the watchdog and drain waits
    limit = 1_000_000 + 900 * total_mbs
    extra = []
    if spec.get("perf"):
        # The memory answers every read after 120 cycles; CYCLES caps the run
        limit = int(os.environ.get("CYCLES", limit))
        extra = ["+perf", f"+read_latency={os.environ.get('READ_LATENCY', 120)}", "+stall=400000"]
        say(f"{case}: at most {limit} cycles")
    log = os.path.join(build, case + ".log")
    with open(log, "w") as out:
        try:
            subprocess.run([tb, "+verilator+error+limit+100000", "+verilator+rand+reset+2",
                            f"+verilator+seed+{seed}", "+test=plan", f"+plan={plan}",
                            f"+timeout={limit}", f"+job_cycles={limit}"] + extra,
                           stdout=out, stderr=subprocess.STDOUT, cwd=ROOT, timeout=6 * 3600)
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out\n")
    text = open(log, errors="replace").read()
    if spec.get("perf") and not perf_report(case, text, windows):
        return 0
    for line in text.splitlines():
        if re.match(r"tb_top: (plan: (context \d+:|context \d+ from|\d+ pictures|fence|ring error|idle|round)|drain|fatal|stage)",
                    line) or line.startswith("tb_top: plan: picture abandoned"):
            say(f"{case}: {line[len('tb_top: '):]}")
    # An assertion or a checker error fails the case even when the testbench reports a pass
    errors = [line for line in text.splitlines()
              if re.search(r"tb_top: ERROR|tb_bus_check: ERROR|Assertion|%Error|wall-clock", line)]
    if re.findall(r"^RESULT: (\w+)", text, re.M) == ["PASS"] and not errors:
        return 1
    for line in errors[:12]:
        say(f"{case}: {line.strip()}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--model", default=os.environ.get("NTV_MODEL", ""))
    parser.add_argument("--tb", default=os.environ.get("NTV_TB_TOP", ""))
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--seeds", type=int, default=1,
                        help="run every case on this many seeds from --seed on")
    parser.add_argument("--prepare-only", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    if not args.model or not os.access(args.model, os.X_OK):
        say(f"the reference model '{args.model}' is missing")
        return 1
    if args.prepare_only:
        for case in args.cases:
            write_plan(case, os.path.join(args.build, case), args.model)
        return 0
    if not args.tb or not os.access(args.tb, os.X_OK):
        say(f"the testbench '{args.tb}' is missing")
        return 1
    passed = failed = known = 0
    for seed in range(args.seed, args.seed + args.seeds):
        # A sweep keeps each seed's runs in a folder of their own
        build = args.build if args.seeds == 1 else os.path.join(args.build, f"seed{seed}")
        label = "" if args.seeds == 1 else f" on seed {seed}"
        for case in args.cases:
            if case not in CASES:
                say(f"{case}: unknown case")
                failed += 1
            elif run_case(case, build, args.model, args.tb, seed):
                say(f"{case} passed{label}")
                passed += 1
            elif known_issue(case):
                say(f"{case} failed{label}, listed as a known issue")
                known += 1
            else:
                say(f"{case} failed{label}")
                failed += 1
    if known:
        say(f"{known} known issues failed as listed")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
