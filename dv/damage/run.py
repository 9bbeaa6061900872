#!/usr/bin/env python3
"""Damaged streams through ntv_top."""
import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
import check  # noqa: E402

# Clean streams: name, lavfi source, size, frames, profile, x264 options
CLEAN = [
    ("qcif_cavlc_ip", "testsrc2", 176, 144, 6, "baseline",
     "keyint=3:ref=1:qp=28:bframes=0:slices=3:cabac=0"),
    ("qcif_cabac_ip", "mandelbrot", 176, 144, 6, "main",
     "keyint=3:ref=2:qp=26:bframes=0:slices=3"),
    ("qcif_cavlc_ipb", "testsrc2", 176, 144, 7, "main",
     "keyint=4:ref=2:qp=28:bframes=1:b-pyramid=none:direct=none:weightb=0:slices=2:cabac=0"),
    ("qcif_cabac_ipb", "mandelbrot", 176, 144, 7, "main",
     "keyint=4:ref=2:qp=27:bframes=1:b-pyramid=none:direct=none:weightb=0:slices=2"),
    ("qcif_cavlc_i_slices8", "testsrc2", 176, 144, 3, "high",
     "keyint=1:qp=24:slices=8:cabac=0:8x8dct=1"),
    ("qcif_cabac_i", "mandelbrot", 176, 144, 3, "high",
     "keyint=1:qp=20:slices=4:8x8dct=1"),
    ("cif_cavlc_ip", "testsrc2", 352, 288, 3, "baseline",
     "keyint=2:ref=1:qp=30:bframes=0:slices=4:cabac=0"),
    ("cif_cabac_ipb", "mandelbrot", 352, 288, 4, "high",
     "keyint=4:ref=2:qp=30:bframes=1:b-pyramid=none:direct=none:weightb=0:slices=4:8x8dct=1"),
    ("qcif_cabac_pyramid_wp", "mandelbrot,fade=in:0:12", 176, 144, 9, "high",
     "keyint=8:ref=3:qp=27:bframes=3:b-pyramid=normal:direct=temporal:weightp=2:weightb=1:slices=3:8x8dct=1"),
    ("qcif_cavlc_pyramid_wp", "testsrc2,fade=in:0:8", 176, 144, 9, "main",
     "keyint=8:ref=3:qp=28:bframes=3:b-pyramid=normal:direct=spatial:weightp=2:weightb=1:slices=2:cabac=0"),
    ("qcif_cabac_direct_spatial", "mandelbrot", 176, 144, 7, "main",
     "keyint=6:ref=2:qp=27:bframes=2:b-pyramid=none:direct=spatial:weightb=0:slices=2"),
    ("qcif_cavlc_implicit", "testsrc2,fade=out:2:6", 176, 144, 8, "main",
     "keyint=8:ref=2:qp=28:bframes=3:b-pyramid=normal:direct=temporal:weightb=1:slices=3:cabac=0"),
]

# Clean streams of the directed cases only
EXTRA = [
    ("hd_cabac_i_single", "testsrc2", 1280, 720, 2, "main",
     "keyint=1:qp=12:slices=1"),
]

# Written streams of the directed cases: name, size, slots. They refer to missing pictures on
# purpose, so a picture is compared with ffmpeg only where the model's decode equals ffmpeg's.
WRITTEN = [
    ("written_bad_refs", 176, 144, 16),
    ("written_gap_mmco5", 176, 144, 16),
    ("written_gap_mmco12", 176, 144, 16),
    ("written_gap_one_ref", 176, 144, 3),
    ("written_gap_nonref", 176, 144, 3),
]

# Interlaced sources of the damage run: name, size, coded height, and whether the source is
# coded as field pictures. Every one has frame_mbs_only_flag 0, so its slots use the field layout.
# Their figures are kept apart from those of the progressive streams.
INTERLACED = [(name, 176, 144, 160, False) for name in (
    "mbaff_cavlc_ip", "mbaff_cabac_ip", "mbaff_cavlc_b_spatial", "mbaff_cavlc_b_temporal",
    "mbaff_cabac_b_pyramid", "mbaff_high_cabac_b_temporal", "mbaff_high_cavlc_8x8",
    "mbaff_constrained_intra", "mbaff_implicit_fade", "mbaff_cabac_slices", "mbaff_cavlc_slices",
    "mbaff_edges")] + [("mbaff_one_pair_row", 176, 32, 32, False)] + [
    (name, 176, 144, 160, True) for name in (
        "written_fields", "written_b_fields", "written_field_marking", "written_paff_mixed")]

# Directed cases: name, clean stream, damage.py options
DIRECTED = [(f"damage.clean_{entry[0]}", entry[0], ["--rate", "0"]) for entry in CLEAN] + [
    ("damage.i_slices8_drop", "qcif_cavlc_i_slices8", ["--drop", "15"]),
    ("damage.cabac_truncate", "qcif_cabac_ip", ["--truncate", "4:600"]),
    ("damage.cavlc_gap", "qcif_cavlc_ip", ["--drop", "6", "--drop", "7", "--drop", "8"]),
    ("damage.hd_single_slice", "hd_cabac_i_single", ["--flip", "3:40:3"]),
    ("damage.cavlc_out_of_range", "qcif_cavlc_ip", ["--flip", "4:476:2"]),
    ("damage.cavlc_truncate", "qcif_cavlc_ip", ["--truncate", "4:450"]),
    ("damage.cabac_overrun", "qcif_cabac_ip", ["--flip", "4:1907:1"]),
    ("damage.cabac_cbp_end", "qcif_cabac_ipb", ["--seed", "22", "--rate", "0.15"]),
    ("damage.mbaff_split_field_top", "mbaff_cavlc_ip", ["--truncate", "6:480"]),
    ("damage.mbaff_split_frame_top", "mbaff_cavlc_ip", ["--truncate", "6:90"]),
    ("damage.mbaff_split_colocated", "mbaff_cavlc_b_temporal", ["--truncate", "12:579"]),
    ("damage.field_conceal_bottom", "written_paff_mixed", ["--truncate", "6:4000", "--truncate", "8:2000"]),
    # Stream 200 of the damage run, committed because the noise filter's choices depend on the
    # ffmpeg version. Made from the clean stream with
    # ffmpeg -i qcif_cabac_pyramid_wp.264 -c copy -bsf:v "noise=amount=if(eq(mod(n+17\,3)\,0)\,0\,4613)" -f h264
    ("damage.cabac_mvd_range", "qcif_cabac_pyramid_wp", ["--file", "qcif_cabac_pyramid_wp_noise17.264"]),
    # Stream 16 of the interlaced damage run, kept for the same reason: an unpaired bottom field waits
    # for output when a frame_num gap fills the DPB, so bumping outputs it ahead of the frame after the
    # gap. Made with ffmpeg -i written_paff_mixed.264 -c copy -f h264
    # -bsf:v "noise=amount=if(eq(mod(n+1\,3)\,0)\,0\,1889)"
    ("damage.paff_gap_bumping", "written_paff_mixed", ["--file", "written_paff_mixed_noise1.264"]),
    # Streams of the damage run that differed from the model, made again from their clean
    # source with the same damage.py seed and rate: qcif_cavlc_implicit.mixed82,
    # qcif_cabac_pyramid_wp.mixed80, written_fields.mixed4 and mbaff_implicit_fade.mixed4
    ("damage.gap_frame_num_backward", "qcif_cavlc_implicit", ["--seed", "82", "--rate", "0.15"]),
    ("damage.bumping_damaged_nonref", "qcif_cabac_pyramid_wp", ["--seed", "80", "--rate", "0.15"]),
    ("damage.field_substitute_parity", "written_fields", ["--seed", "4", "--rate", "0.15"]),
    ("damage.gap_status_intra", "mbaff_implicit_fade", ["--seed", "4", "--rate", "0.15"]),
    # Stream 1209 of the damage run, committed for the same reason as stream 200. Made with
    # ffmpeg -i qcif_cavlc_pyramid_wp.264 -c copy -bsf:v "noise=amount=if(eq(mod(n+101\,3)\,0)\,0\,2289)" -f h264
    # It is simulated with the seed of that stream, because the design's DONE differs from the
    # model's with seed 101 and equals it with seed 0
    ("damage.pps_out_of_range", "qcif_cavlc_pyramid_wp",
     ["--file", "qcif_cavlc_pyramid_wp_noise101.264", "--sim-seed", "101"]),
    # Stream 1820 of the damage run, whose third slice starts with the illegal codIOffset 511, so
    # ntv_cabac fails its init while the slice's first mb_type request waits. Made from the clean
    # stream with python3 dv/streams/damage.py qcif_cabac_pyramid_wp.264 out.264 --seed 152 --rate 0.15
    ("damage.cabac_init_error", "qcif_cabac_pyramid_wp", ["--file", "qcif_cabac_pyramid_wp_mixed152.264"]),
    # The same damage made by damage.py, whose report splits the jobs as the damage run does
    ("damage.cabac_init_error_run", "qcif_cabac_pyramid_wp", ["--seed", "152", "--rate", "0.15"]),
] + [(f"damage.{entry[0]}", entry[0], ["--rate", "0"]) for entry in WRITTEN]

# Clean streams of the bus-error cases of clients that the I and P stream leaves idle; co-located
# reads are made only for direct macroblocks of B slices
BUS_EXTRA = [
    ("qcif_cabac_ipb_direct", "mandelbrot", 176, 144, 7, "main",
     "keyint=4:ref=2:qp=27:bframes=1:b-pyramid=none:direct=spatial:weightb=0:slices=2"),
]
BUS_STREAM = {"col_read": "qcif_cabac_ipb_direct"}

# Bus-error cases: every memory client of the context under test, with SLVERR and DECERR
BUS_CLIENTS = ["dma_read", "ps_read", "ring_read", "col_read", "refc_read",
               "ps_write", "ring_write", "motion_write", "pixel_write", "desc_write"]
BUS_RESPONSES = {"slverr": 2, "decerr": 3}

# Failing-region cases: the bus-error clients with the error map apart from the pixels, each on
# fixed seeds, streams and responses. Command fetch and completion writes belong to no context,
# and an error on them is fatal, so they have no region case.
REGION_CLIENTS = ["dma_read", "ps_read", "ps_write", "ring_write", "ring_read", "col_read",
                  "motion_write", "refc_read", "pixel_write", "emap_write", "desc_write"]
REGION_RUNS = [("qcif_cavlc_ip", 1, "slverr"), ("qcif_cabac_ipb_direct", 2, "decerr"),
               ("qcif_cavlc_ip", 3, "decerr"), ("qcif_cabac_ipb_direct", 4, "slverr")]
# Seeds 3 and 4 start the region later (except on the stream reads), fail the PPS records alone on the parameter set clients,
# and lower the memory's ready chance from 70% so that requests wait longer for the port
REGION_SEED_OPTIONS = {3: ["+region_delay=5000", "+region_ready=40"],
                       4: ["+region_delay=2500", "+region_ready=30"]}
REGION_SHORT = [("refc_read", 0), ("ring_write", 1), ("pixel_write", 0)]

# Back end watchdog cases: the stage whose ready the testbench holds low
WATCHDOG_STAGES = ["itq", "inter"]

# Buffers of the testbench's context, as the model is told
SLOTS = 16
IBUF_BYTES = "4M"
JOB_CYCLES_BASE = 200_000
JOB_CYCLES_PER_MB = 25_000

print_lock = threading.Lock()
REUSE = False


def say(text):
    with print_lock:
        print(text, flush=True)


def run(command, log, timeout):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                  cwd=ROOT).returncode
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out\n")
            return -1


def failure_line(line):
    """Errors of the testbench, the bus checker, assertions and $error."""
    return ("tb_top: ERROR" in line or "tb_bus_check: ERROR" in line or "Assertion failed" in line
            or "%Error" in line)


def slot_bytes(width, height):
    return ((width + 31) // 32) * ((height + 31) // 32) * 2048 + 65536


def model_commands(path, stream, jobs, width, height, slots=SLOTS):
    with open(path, "w") as f:
        f.write(f"OPEN ctx=2 dpb=0x8000_0000 slots={slots} slot_size={slot_bytes(width, height)} "
                f"ibuf=0x9000_0000 ibuf_len={IBUF_BYTES} tag=1\n")
        for tag, start, stop in jobs:
            f.write(f"DECODE ctx=2 file={stream} offset={start} len={stop - start} tag={tag}\n")
        f.write("FLUSH ctx=2 tag=2\nCLOSE ctx=2 tag=3\n")


def read_pics(path):
    pics = []
    for line in open(path):
        if line.startswith("PIC "):
            fields = dict(item.split("=", 1) for item in line.split()[1:])
            pics.append({"tag": int(fields["tag"]), "poc": int(fields["poc"]),
                         "errmb": int(fields["errmb"])})
    return pics


def read_frames(path, frame_bytes):
    data = open(path, "rb").read() if os.path.exists(path) else b""
    return [data[i:i + frame_bytes] for i in range(0, len(data) - frame_bytes + 1, frame_bytes)]


def prepare_clean(build, entry, model):
    """Encode one clean stream and decode it with ffmpeg and the model; returns its facts."""
    name, source, width, height, frames, profile, options = entry
    folder = os.path.join(build, "clean", name)
    os.makedirs(folder, exist_ok=True)
    stream = os.path.join(folder, name + ".264")

    # A source may carry filters after its name, such as a fade for weighted prediction
    generator, _, filters = source.partition(",")
    lavfi = f"{generator}=size={width}x{height}:rate=25" + (f",{filters}" if filters else "")
    subprocess.run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-f", "lavfi", "-i",
                    lavfi, "-frames:v", str(frames),
                    "-c:v", "libx264", "-threads", "1", "-pix_fmt", "yuv420p", "-profile:v", profile,
                    "-x264-params", f"threads=1:weightp=0:{options}", "-f", "h264", stream],
                   check=True)
    subprocess.run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-i", stream, "-f",
                    "rawvideo", "-pix_fmt", "yuv420p", os.path.join(folder, "ffmpeg.yuv")],
                   check=True)
    data = open(stream, "rb").read()
    _, units, ranges = check.access_units(data)
    jobs = [(100 + k, start, stop) for k, (start, stop) in enumerate(ranges)]
    model_commands(os.path.join(folder, "commands.txt"), stream, jobs, width, height)
    if run([model, os.path.join(folder, "commands.txt"), folder],
           os.path.join(folder, "model.log"), 600) != 0:
        raise RuntimeError(f"the model cannot decode the clean stream {name}")
    frame_bytes = width * height * 3 // 2
    expected = read_frames(os.path.join(folder, "ffmpeg.yuv"), frame_bytes)
    tags = [p["tag"] - 100 for p in read_pics(os.path.join(folder, "completions.txt"))]
    if len(tags) != len(expected):
        raise RuntimeError(f"{name}: the model outputs {len(tags)} pictures, ffmpeg {len(expected)}")
    say(f"damage: clean stream {name}, {len(units)} access units, {len(data)} bytes")
    model_frames = read_frames(os.path.join(folder, "output_ctx2.yuv"), frame_bytes)
    return {"name": name, "width": width, "height": height, "data": data, "path": stream,
            "expected": dict(zip(tags, expected)), "order": tags, "slots": SLOTS, "agree": None,
            "model_frames": model_frames}


def prepare_written(build, entry, model):
    """Copy one written stream and decode it with ffmpeg and the model; the pictures that both
    decode alike are the ones compared with ffmpeg."""
    name, width, height, slots = entry[:4]
    folder = os.path.join(build, "clean", name)
    os.makedirs(folder, exist_ok=True)
    stream = os.path.join(folder, name + ".264")
    shutil.copyfile(os.path.join(ROOT, "dv", "tests", "cases", name + ".264"), stream)
    subprocess.run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-i", stream, "-f",
                    "rawvideo", "-pix_fmt", "yuv420p", os.path.join(folder, "ffmpeg.yuv")],
                   check=True)
    data = open(stream, "rb").read()
    _, units, ranges = check.access_units(data)
    jobs = [(100 + k, start, stop) for k, (start, stop) in enumerate(ranges)]
    model_commands(os.path.join(folder, "commands.txt"), stream, jobs, width, height, slots)
    if run([model, os.path.join(folder, "commands.txt"), folder],
           os.path.join(folder, "model.log"), 600) != 0:
        raise RuntimeError(f"the model cannot decode the written stream {name}")
    frame_bytes = width * height * 3 // 2
    ffmpeg_frames = read_frames(os.path.join(folder, "ffmpeg.yuv"), frame_bytes)
    model_frames = read_frames(os.path.join(folder, "output_ctx2.yuv"), frame_bytes)
    tags = [p["tag"] - 100 for p in read_pics(os.path.join(folder, "completions.txt"))]
    expected = dict(zip(tags, ffmpeg_frames))
    agree = {k for k, frame in zip(tags, model_frames) if expected.get(k) == frame}
    say(f"damage: stream file {name}, {len(units)} access units, {len(data)} bytes, "
        f"{len(agree)} of {len(tags)} pictures of the model equal ffmpeg's")
    return {"name": name, "width": width, "height": height, "data": data, "path": stream,
            "expected": expected, "order": tags, "slots": slots, "agree": agree}


def prepare_interlaced(build, entry, model):
    name, width, height, coded_height, field_pictures = entry
    clean = prepare_written(build, (name, width, height, SLOTS), model)
    clean["coded_height"] = coded_height
    clean["field_pictures"] = field_pictures
    return clean


def crop_rows(yuv, width, coded_height, height):
    """The top rows of a 4:2:0 picture dumped at its coded height; other sizes are left as they are."""
    if coded_height == height or len(yuv) != width * coded_height * 3 // 2:
        return yuv
    luma = coded_height * width
    chroma = luma // 4
    half = (width // 2) * (height // 2)
    return yuv[:width * height] + yuv[luma:luma + half] + yuv[luma + chroma:luma + chroma + half]


def make_damaged(clean, seed, method, folder, options=None):
    """Damage one clean stream; returns the damaged bytes and the damage.py report, if any."""
    out = os.path.join(folder, "damaged.264")
    if REUSE and os.path.exists(out):
        report = os.path.join(folder, "damaged.txt")
        return open(out, "rb").read(), check.read_report(report) if os.path.exists(report) else None
    if options and options[0] == "--file":
        shutil.copyfile(os.path.join(ROOT, "dv", "tests", "cases", "damaged", options[1]), out)
        return open(out, "rb").read(), None
    if options:
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "streams", "damage.py"), clean["path"],
                        out, "--seed", "0"] + options, check=True, stdout=subprocess.DEVNULL)
        return open(out, "rb").read(), check.read_report(os.path.join(folder, "damaged.txt"))
    if method == "noise":
        amount = 1500 + (seed * 389) % 3500
        expression = f"if(eq(mod(n+{seed}\\,3)\\,0)\\,0\\,{amount})"
        subprocess.run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-i", clean["path"],
                        "-c", "copy", "-bsf:v", f"noise=amount={expression}", "-f", "h264", out],
                       check=True)
        return open(out, "rb").read(), None
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "streams", "damage.py"), clean["path"],
                    out, "--seed", str(seed), "--rate", "0.15"], check=True, stdout=subprocess.DEVNULL)
    return open(out, "rb").read(), check.read_report(os.path.join(folder, "damaged.txt"))


def picture_differences(i, p, model_pics, model_frames, model_maps, width, height):
    """What differs between output picture i of the design and of the model, one line each."""
    if i >= len(model_pics) or i >= len(model_frames):
        return [f"picture {i} (tag {p['tag']}, poc {p['poc']}): output by the design only"]
    want = model_pics[i]
    name = f"picture {i} (tag {want['tag']}, poc {want['poc']})"
    lines = []
    if (p["tag"], p["poc"]) != (want["tag"], want["poc"]):
        lines.append(f"{name}: order, the design outputs tag {p['tag']} poc {p['poc']}")
    if p["errmb"] != want["errmb"]:
        lines.append(f"{name}: errmb {p['errmb']} where the model has {want['errmb']}")
    count, first = check.picture_difference(p.get("yuv", b""), model_frames[i], width, height)
    if count < 0:
        lines.append(f"{name}: pixels, the design wrote {len(p.get('yuv', b''))} bytes")
    elif count:
        lines.append(f"{name}: pixels, {count} macroblocks differ, first at x={first[0]} y={first[1]}")
    got_map = p.get("emap", b"")
    want_map = model_maps[i] if i < len(model_maps) else b""
    if got_map != want_map:
        where = next((k for k in range(min(len(got_map), len(want_map))) if got_map[k] != want_map[k]), None)
        if where is None:
            lines.append(f"{name}: error map of {len(got_map)} bytes where the model has {len(want_map)}")
        else:
            lines.append(f"{name}: error map, first at macroblock {where} design {got_map[where]} "
                         f"model {want_map[where]}")
    return lines


def run_case(build, tb, model, clean, index, seed, method, keep, directed=None):
    case_id = f"damage.{clean['name']}.{method}{seed}"
    folder = os.path.join(build, "runs", f"{index:04d}_{clean['name']}_{method}{seed}")
    if directed:
        case_id = directed[0]
        folder = os.path.join(build, "runs", case_id)

        # Take the simulation seed of a directed case from its options, where one is given
        options = list(directed[1])
        if "--sim-seed" in options:
            at = options.index("--sim-seed")
            seed = int(options[at + 1])
            del options[at:at + 2]
        directed = (directed[0], options)
    os.makedirs(folder, exist_ok=True)
    width, height = clean["width"], clean["height"]
    pic_mbs = (width // 16) * (height // 16)
    interlaced = "coded_height" in clean
    result = {"id": case_id, "checked": 0, "matched": 0, "misses": [], "failures": [],
              "pictures": 0, "model_equal": 0, "end_mb": 0, "ring": None, "done": None,
              "interlaced": interlaced, "cabac": "cabac" in clean["name"], "differences": []}
    try:
        damaged, report = make_damaged(clean, seed, method, folder, directed[1] if directed else None)
        if interlaced:
            # A picture is compared whole, when every access unit up to the one after it is intact,
            # so that both fields of a pair are
            first, jobs = check.first_damaged_unit(clean["data"], damaged, report)
            checked = {k: [(0, pic_mbs)] for k in clean["agree"] if k + 1 < first or
                       (k < first and not clean["field_pictures"])}
        else:
            checked, jobs = check.checked_slices(clean["data"], damaged, pic_mbs, report)
        if clean["agree"] is not None:
            checked = {k: v for k, v in checked.items() if k in clean["agree"]}
        jobs = [(100 + k, start, stop) for k, start, stop in jobs]
        stream = os.path.join(folder, "damaged.264")
        with open(os.path.join(folder, "jobs.txt"), "w") as f:
            for tag, start, stop in jobs:
                f.write(f"{start} {stop - start} {tag}\n")

        # Reference model on the damaged stream
        tb_log = os.path.join(folder, "tb.log")
        finished = REUSE and os.path.exists(tb_log) and "RESULT: " in open(tb_log, errors="replace").read()
        model_commands(os.path.join(folder, "commands.txt"), stream, jobs, width, height, clean["slots"])
        if run([model, os.path.join(folder, "commands.txt"), folder], os.path.join(folder, "model.log"), 600) != 0:
            result["failures"].append("the reference model failed")

        # The design through ntv_top
        job_cycles = JOB_CYCLES_BASE + JOB_CYCLES_PER_MB * pic_mbs
        status = 0 if finished else run([tb, "+verilator+error+limit+100000", "+verilator+rand+reset+2",
                      f"+verilator+seed+{seed}", "+test=damage", f"+stream={stream}",
                      f"+jobs={os.path.join(folder, 'jobs.txt')}",
                      f"+dump={os.path.join(folder, 'dut.txt')}", f"+width={width}", f"+height={height}",
                      f"+ring={os.path.join(folder, 'records_ctx2.bin')}", f"+job_cycles={job_cycles}",
                      f"+open_slots={clean['slots']}"] + (
                      [f"+coded_height={clean['coded_height']}"] if interlaced else []) + (
                      ["+field_layout"] if interlaced else []) + [
                      f"+timeout={job_cycles * (len(jobs) + 3)}"], tb_log, 3600)
        log = open(tb_log, errors="replace").read()
        if status == -1:
            result["failures"].append("wall-clock time-out of the simulation")
        # Ring differences are diagnosed below rather than counted here
        for line in log.splitlines():
            if failure_line(line) and "ERROR ring:" not in line:
                result["failures"].append(line.strip())
        dump = os.path.join(folder, "dut.txt")
        if os.path.exists(dump) and os.path.exists(os.path.join(folder, "records_ctx2.bin")):
            result["end_mb"], result["ring"] = check.ring_difference(
                os.path.join(folder, "records_ctx2.bin"), check.read_dump_ring(dump))
            if result["ring"]:
                result["differences"].append(f"ring: {result['ring']}")
        if "RESULT: " not in log:
            result["failures"].append("the testbench did not finish")
        result["retired"] = "RESULT: " in log and not any(
            w in log for w in ("not retired", "did not retire", "watchdog:", "status=TIMEOUT", "status=ABORTED"))
        result["inside"] = "outside" not in log

        # Clean slices against ffmpeg's decode of the clean stream
        frame_bytes = width * height * 3 // 2
        pictures = check.read_dump(os.path.join(folder, "dut.txt")) if os.path.exists(
            os.path.join(folder, "dut.txt")) else []
        # Interlaced sources are coded taller than they are shown; compare the shown rows only
        if interlaced:
            for p in pictures:
                p["yuv"] = crop_rows(p.get("yuv", b""), width, clean["coded_height"], height)
        result["pictures"] = len(pictures)
        for k, slices in sorted(checked.items()):
            in_set = [False] * pic_mbs
            for first, end in slices:
                for mb in range(first, end):
                    in_set[mb] = True
            expected = clean["expected"].get(k)
            candidates = [p for p in pictures if p["tag"] == 100 + k and len(p.get("yuv", b"")) == frame_bytes]
            for first, end in slices:
                if expected is None:
                    result["checked"] += 1
                    result["misses"].append(f"picture {k} slice at macroblock {first}: ffmpeg has no such picture")
                    continue

                # A slice whose every sample lies next to damage has nothing to compare
                if interlaced:
                    result["checked"] += 1
                    if any(p["yuv"] == expected for p in candidates):
                        result["matched"] += 1
                    else:
                        result["misses"].append(f"picture {k}: not output or differs from ffmpeg")
                    continue
                if check.compare_slice(expected, expected, width, height, first, end, in_set)[2] == 0:
                    continue
                result["checked"] += 1
                if not candidates:
                    result["misses"].append(f"picture {k} slice at macroblock {first}: not output")
                    continue
                best = None
                for p in candidates:
                    count, where, _ = check.compare_slice(p["yuv"], expected, width, height, first, end, in_set)
                    if best is None or count < best[0]:
                        best = (count, where, p)
                if best[0] == 0:
                    result["matched"] += 1
                else:
                    plane, x, y, got, want = best[1]
                    result["misses"].append(
                        f"picture {k} (poc {best[2]['poc']}) slice at macroblock {first}: {best[0]} samples "
                        f"differ, first plane {plane} x={x} y={y} got {got} expected {want}")

        # Every output picture against the model's decode of the same damaged stream
        model_pics = read_pics(os.path.join(folder, "completions.txt"))
        model_frames = read_frames(os.path.join(folder, "output_ctx2.yuv"), frame_bytes)
        map_bytes = (width // 16) * (clean.get("coded_height", height) // 16)
        model_maps = read_frames(os.path.join(folder, "emap_ctx2.bin"), map_bytes)
        for i, p in enumerate(pictures):
            if i < len(model_pics) and i < len(model_frames) and i < len(model_maps) and \
                    p["tag"] == model_pics[i]["tag"] and p["poc"] == model_pics[i]["poc"] and \
                    p["errmb"] == model_pics[i]["errmb"] and p.get("yuv") == model_frames[i] and \
                    p.get("emap") == model_maps[i]:
                result["model_equal"] += 1
            else:
                result["differences"] += picture_differences(i, p, model_pics, model_frames, model_maps,
                                                             width, height)
        for i in range(len(pictures), len(model_pics)):
            result["differences"].append(f"picture {i} (tag {model_pics[i]['tag']}, poc {model_pics[i]['poc']}): "
                                         f"output by the model only")
        result["model_pictures"] = len(model_pics)

        # Every DONE with its status and slice counts against the model's
        got_done = [line.split("] ", 1)[1].strip() for line in log.splitlines() if "] DONE " in line]
        want_done = [line.strip() for line in open(os.path.join(folder, "completions.txt")) if line.startswith("DONE")]
        if got_done != want_done:
            for got, want in zip(got_done + [""] * len(want_done), want_done + [""] * len(got_done)):
                if got != want:
                    result["done"] = f"{got or 'no DONE'} where the model has {want or 'no DONE'}"
                    result["differences"].append(f"done: {result['done']}")
                    break
    except Exception as exc:  # a case that cannot run fails
        result["failures"].append(f"case could not run: {exc}")
        result.setdefault("retired", False)
        result.setdefault("inside", False)
        result.setdefault("model_pictures", 0)
    if not keep and not result["failures"] and not result["misses"] and not result["differences"]:
        shutil.rmtree(folder, ignore_errors=True)
    return result


def run_buserr(build, tb, clean, client, response, keep, region_seed=None):
    """Three contexts decode one clean stream, and one burst of one client of context 2 fails,
    or with response None, one back end stage of context 2 stalls until the watchdog fires.
    With a region seed, the client's region of context 2 fails and a new DECODE follows."""
    watchdog = response is None
    region = region_seed is not None
    case_id = f"damage.{client}" if watchdog else f"damage.buserr_{client}_{response}"
    if region:
        case_id = f"damage.region_{client}_{response}_{clean['name']}_s{region_seed}"
    folder = os.path.join(build, "runs", case_id)
    os.makedirs(folder, exist_ok=True)
    width, height = clean["width"], clean["height"]
    pic_mbs = (width // 16) * (height // 16)
    frame_bytes = width * height * 3 // 2
    result = {"id": case_id, "checked": 0, "matched": 0, "misses": [], "failures": [],
              "pictures": 0, "model_equal": 0, "end_mb": 0, "ring": None, "retired": True, "inside": True}
    try:
        _, _, ranges = check.access_units(clean["data"])
        with open(os.path.join(folder, "jobs.txt"), "w") as f:
            for k, (start, stop) in enumerate(ranges):
                f.write(f"{start} {stop - start} {100 + k}\n")
        job_cycles = JOB_CYCLES_BASE + JOB_CYCLES_PER_MB * pic_mbs
        tb_log = os.path.join(folder, "tb.log")
        status = run([tb, "+verilator+error+limit+100000", "+verilator+rand+reset+2",
                      f"+verilator+seed+{region_seed if region else 7}", "+test=buserr"] + (
                      ["+err_region"] + REGION_SEED_OPTIONS.get(region_seed, []) if region else []) + (
                      ["+region_pps"] if region and region_seed in REGION_SEED_OPTIONS and
                       client.startswith("ps_") else []) + [ f"+stream={clean['path']}", f"+jobs={os.path.join(folder, 'jobs.txt')}",
                      f"+dump={os.path.join(folder, 'dut.txt')}", f"+width={width}", f"+height={height}",
                      f"+err_client={client}", f"+err_resp={BUS_RESPONSES.get(response, 2)}",
                      f"+job_cycles={job_cycles}", f"+timeout={job_cycles * 4 * (len(ranges) + 6)}"],
                     tb_log, 3600)
        log = open(tb_log, errors="replace").read()
        if status == -1:
            result["failures"].append("wall-clock time-out of the simulation")
        for line in log.splitlines():
            if failure_line(line) and "ERROR ring:" not in line:
                result["failures"].append(line.strip())
        if "RESULT: " not in log:
            result["failures"].append("the testbench did not finish")
        result["retired"] = "RESULT: " in log and "not retired" not in log and "watchdog:" not in log
        result["inside"] = "outside" not in log
        if region:
            result["first"] = next((line.strip() for line in log.splitlines() if failure_line(line)), "")
            result["notes"] = [line.split("tb_top: region: ", 1)[1].strip() for line in log.splitlines()
                               if "tb_top: region: " in line and "tb_top: ERROR" not in line]

        # The other contexts and the reopened context must give every picture exactly
        pictures = check.read_dump(os.path.join(folder, "dut.txt"))
        expected = clean["expected"]
        in_order = [expected[t] for t in clean["order"]]
        for ctx in (5, 9):
            mine = [p for p in pictures if p["ctx"] == ctx]
            if len(mine) != len(in_order):
                result["failures"].append(f"context {ctx} output {len(mine)} pictures, ffmpeg has {len(in_order)}")
            for p in mine:
                result["checked"] += 1
                if p.get("yuv") == expected.get(p["tag"] - ctx * 1000 - 100):
                    result["matched"] += 1
                else:
                    result["misses"].append(f"context {ctx} picture tag {p['tag']} differs from ffmpeg")
        # Every picture the watchdog case's context outputs before its CLOSE must be a clean
        # one, so the abandoned picture and pictures predicted from it are never output. The
        # same holds for the old jobs of a region case.
        again_tag = 2500 if region else 2999
        if watchdog or region:
            before = [p for p in pictures if p["ctx"] == 2 and p["tag"] < again_tag]
            say(f"damage: {case_id}: context 2 output {len(before)} pictures before its CLOSE")
            for p in before:
                result["checked"] += 1
                if p.get("yuv") == expected.get(p["tag"] - 2000 - 100):
                    result["matched"] += 1
                else:
                    result["misses"].append(f"context 2 picture tag {p['tag']} before its CLOSE "
                                            f"differs from ffmpeg")
        # The reopened context, or the DECODE written during the fence, against the model
        again = [p for p in pictures if p["ctx"] == 2 and p["tag"] == again_tag]
        want = clean["model_frames"] if region else in_order
        label = "the new DECODE" if region else "the reopened context"
        if len(again) != len(want):
            result["failures"].append(f"{label} output {len(again)} pictures, "
                                      f"{'the model' if region else 'ffmpeg'} has {len(want)}")
        for i, p in enumerate(again):
            result["checked"] += 1
            if i < len(want) and p.get("yuv") == want[i]:
                result["matched"] += 1
            else:
                result["misses"].append(f"{label}: picture {i} differs from the "
                                        f"{'model' if region else 'ffmpeg'}")
        result["pictures"] = len(pictures)
        result["model_equal"] = len(pictures)
        result["model_pictures"] = len(pictures)
    except Exception as exc:  # a case that cannot run fails
        result["failures"].append(f"case could not run: {exc}")
        result["retired"] = False
    if not keep and not result["failures"] and not result["misses"]:
        shutil.rmtree(folder, ignore_errors=True)
    return result


def main():
    parser = argparse.ArgumentParser(description="Run damaged streams through ntv_top.")
    parser.add_argument("build")
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--interlaced", type=int, default=0,
                        help="damaged streams of the interlaced sources, counted apart")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep the files of passing cases")
    parser.add_argument("--directed", action="store_true", help="run the directed cases as well")
    parser.add_argument("--buserr", action="store_true", help="run the bus-error cases as well")
    parser.add_argument("--watchdog", action="store_true", help="run the back end watchdog cases as well")
    parser.add_argument("--region", action="store_true",
                        help="run the failing-region cases of every client on every seed as well")
    parser.add_argument("--region-short", action="store_true",
                        help="run the few failing-region cases of make test-damage as well")
    parser.add_argument("--strict", action="store_true",
                        help="fail a case on any miss or model difference, as make test does")
    parser.add_argument("--every", type=int, default=1,
                        help="run only every Nth round of damaged streams (a round is one stream of each "
                             "source), keeping the streams and seeds of the whole run")
    parser.add_argument("--start", type=int, default=0,
                        help="leave out the damaged streams numbered below this, in both parts")
    parser.add_argument("--streams", default="",
                        help="run only the damaged streams numbered here, separated by commas, in both parts")
    parser.add_argument("--only", default="",
                        help="run only the directed cases named here, separated by commas")
    parser.add_argument("--reuse", action="store_true",
                        help="check the files of simulations that finished before instead of running them again")
    args = parser.parse_args()
    global REUSE
    REUSE = args.reuse
    build = os.path.abspath(args.build)
    tb = os.path.join(build, "obj", "tb_top")
    model = os.path.join(build, "ntv_model")
    xfail = set()
    for line in open(os.path.join(ROOT, "dv", "xfail.txt")):
        if line.strip() and not line.startswith("#"):
            xfail.add(line.split()[0])

    cleans = [prepare_clean(build, entry, model) for entry in CLEAN]
    by_name = {c["name"]: c for c in cleans}
    if args.directed:
        for entry in EXTRA:
            by_name[entry[0]] = prepare_clean(build, entry, model)
        for entry in WRITTEN:
            by_name[entry[0]] = prepare_written(build, entry, model)

        # Interlaced sources of the directed cases
        wanted = {clean for _, clean, _ in DIRECTED}
        for entry in INTERLACED:
            if entry[0] in wanted:
                by_name[entry[0]] = prepare_interlaced(build, entry, model)
    if args.buserr or args.region or args.region_short:
        for entry in BUS_EXTRA:
            by_name[entry[0]] = prepare_clean(build, entry, model)

    # Stream n: clean stream n mod 8, then ffmpeg's noise filter and damage.py by turns
    cases = []
    chosen_streams = {int(item) for item in args.streams.split(",") if item}

    def selected(n, round_number):
        if chosen_streams:
            return n in chosen_streams
        return round_number % args.every == 0 and n >= args.start

    for n in range(args.count):
        round_number = n // len(cleans)
        method = "noise" if round_number % 2 == 0 else "mixed"
        if selected(n, round_number):
            cases.append((n, cleans[n % len(cleans)], round_number + 1, method))
    if args.interlaced:
        sources = [prepare_interlaced(build, entry, model) for entry in INTERLACED]
        for n in range(args.interlaced):
            round_number = n // len(sources)
            method = "noise" if round_number % 2 == 0 else "mixed"
            if selected(n, round_number):
                cases.append((args.count + n, sources[n % len(sources)], round_number + 1, method))
    if args.every > 1:
        say(f"damage: every {args.every}th round only, {len(cases)} damaged streams")

    totals = {"checked": 0, "matched": 0, "pictures": 0, "model_equal": 0, "model_pictures": 0}
    passed = failed = known = 0
    not_retired = outside = ring_cases = end_mb_cases = 0

    # Figures by group: CAVLC and CABAC progressive streams, and the interlaced sources
    groups = {name: {"streams": 0, "not_retired": 0, "outside": 0, "checked": 0, "matched": 0}
              for name in ("CAVLC", "CABAC", "interlaced")}
    # A stopped run reports the streams that finished and fails
    stopped = threading.Event()
    futures = []

    def stop(*_):
        stopped.set()
        for waiting in futures:
            waiting.cancel()

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    finished = 0

    # Keep every difference from the model of this run in a file of its own
    stamp = time.strftime("%Y%m%d-%H%M%S", time.gmtime())
    difference_path = os.path.join(build, f"differences-{stamp}.txt")
    difference_file = open(difference_path, "w")
    difference_file.write("# stream: picture or record, kind of difference\n")
    latest = os.path.join(build, "differences.txt")
    if os.path.islink(latest) or os.path.exists(latest):
        os.remove(latest)
    os.symlink(os.path.basename(difference_path), latest)
    difference_streams = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures += [pool.submit(run_case, build, tb, model, clean, n, seed, method, args.keep)
                    for n, clean, seed, method in cases]
        if args.buserr:
            futures += [pool.submit(run_buserr, build, tb, by_name[BUS_STREAM.get(client, "qcif_cavlc_ip")],
                                    client, response, args.keep)
                        for client in BUS_CLIENTS for response in BUS_RESPONSES]
        # Failing regions, the co-located reads on the stream with direct macroblocks only
        regions = []
        if args.region:
            regions = [(client, run_entry) for client in REGION_CLIENTS for run_entry in REGION_RUNS]
        elif args.region_short:
            regions = [(client, REGION_RUNS[k]) for client, k in REGION_SHORT]
        for client, (stream, seed, response) in regions:
            stream = BUS_STREAM.get(client, stream)
            futures.append(pool.submit(run_buserr, build, tb, by_name[stream], client, response, args.keep,
                                       seed))
        if args.watchdog:
            futures += [pool.submit(run_buserr, build, tb, by_name["qcif_cavlc_ip"], f"watchdog_{stage}", None,
                                    args.keep) for stage in WATCHDOG_STAGES]
        if args.directed:
            chosen = [case for case in DIRECTED if not args.only or case[0] in args.only.split(",")]
            futures += [pool.submit(run_case, build, tb, model, by_name[clean], 0, 0, "directed", args.keep,
                                    (name, options)) for name, clean, options in chosen]
        for done_count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            if stopped.is_set():
                break
            finished = done_count
            r = future.result()
            if done_count % 50 == 0:
                share = 100.0 * totals["matched"] / totals["checked"] if totals["checked"] else 0.0
                say(f"damage: progress {done_count} of {len(futures)} streams, {not_retired} not retired, "
                    f"{outside} with a write outside, {totals['matched']} of {totals['checked']} clean "
                    f"slices match ({share:.2f}%)")
            group = groups["interlaced" if r.get("interlaced") else ("CABAC" if r.get("cabac") else "CAVLC")]
            group["streams"] += 1
            group["not_retired"] += 0 if r["retired"] else 1
            group["outside"] += 0 if r["inside"] else 1
            group["checked"] += r["checked"]
            group["matched"] += r["matched"]
            if r.get("interlaced"):
                # Interlaced streams stay out of the totals and the target
                not_retired += 0 if r["retired"] else 1
                outside += 0 if r["inside"] else 1
            else:
                for key in totals:
                    totals[key] += r.get(key, 0)
                not_retired += 0 if r["retired"] else 1
                outside += 0 if r["inside"] else 1
            for difference in r.get("differences", []):
                difference_file.write(f"{r['id']}: {difference}\n")
            if r.get("differences"):
                difference_streams += 1
                difference_file.flush()
            for miss in r["misses"]:
                say(f"damage: miss {r['id']}: {miss}")
            for failure in r["failures"][:5]:
                say(f"damage: {r['id']}: {failure}")
            if r["ring"]:
                say(f"damage: {r['id']}: {r['ring']}")
                ring_cases += 1
            if r["end_mb"]:
                end_mb_cases += 1
            if r.get("done"):
                say(f"damage: {r['id']}: {r['done']}")
            for note in r.get("notes", []):
                say(f"damage: {r['id']}: {note}")
            if r.get("first"):
                say(f"damage: {r['id']}: first failure: {r['first']}")
            bad = bool(r["failures"]) or (args.strict and (r["misses"] or r["model_equal"] != r["pictures"]
                                                           or r["pictures"] != r.get("model_pictures", 0)
                                                           or r["ring"] or r.get("done")))
            line = (f"{r['id']}: {r['matched']} of {r['checked']} clean slices match ffmpeg, "
                    f"{r['model_equal']} of {r['pictures']} pictures equal the model's "
                    f"{r.get('model_pictures', 0)}")
            if not bad:
                say(f"damage: {line}, passed")
                passed += 1
            elif r["id"] in xfail:
                say(f"damage: {line}, failed, listed as a known issue")
                known += 1
            else:
                say(f"damage: {line}, failed")
                failed += 1

    if stopped.is_set():
        say(f"damage: stopped after {finished} of {len(futures)} streams, the figures below count those only")
        failed += 1
    for name, group in groups.items():
        if group["streams"]:
            part = 100.0 * group["matched"] / group["checked"] if group["checked"] else 0.0
            unit = "whole pictures" if name == "interlaced" else "clean slices"
            say(f"damage: {name}: {group['streams']} streams, {group['not_retired']} with a job that did "
                f"not retire, {group['outside']} with a write outside its buffers, {group['matched']} of "
                f"{group['checked']} {unit} match ffmpeg ({part:.2f}%)")
    share = 100.0 * totals["matched"] / totals["checked"] if totals["checked"] else 0.0
    say(f"damage: {finished if stopped.is_set() else len(cases)} streams, {not_retired} with a job that did not retire or ended "
        f"TIMEOUT or ABORTED, {outside} with a write outside its buffers")
    say(f"damage: {totals['matched']} of {totals['checked']} clean slices match ffmpeg ({share:.2f}%), "
        f"{totals['model_equal']} of {totals['pictures']} output pictures equal the model")
    say(f"damage: {ring_cases} streams with a ring difference besides end_mb, {end_mb_cases} with "
        f"slice records whose end_mb differs")
    difference_file.close()
    say(f"damage: {difference_streams} streams differ from the model, listed in {difference_path}")
    # The share is the target of the whole run; make test judges its cases one by one
    if args.count and totals["checked"] == 0:
        say("damage: no clean slice was checked")
        failed += 1
    elif args.count and share < 99.0:
        say("damage: below the 99% target")
        failed += 0 if args.strict else 1
    if known:
        say(f"{known} known issues failed as listed")
    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
