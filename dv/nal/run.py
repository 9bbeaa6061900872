#!/usr/bin/env python3
"""Run the ntv_nal cases: make streams with ffmpeg, simulate, compare with trace_headers."""
import os
import subprocess
import sys

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nal_check as nc  # noqa: E402

JOB_DECODE = 1
JOB_OPEN = 0

STREAMS = {
    "baseline": ["-profile:v", "baseline", "-x264-params", "slices=2:ref=3:bframes=0:keyint=4"],
    "main_b": ["-profile:v", "main", "-x264-params",
               "slices=2:ref=3:bframes=2:b-adapt=0:weightp=2:b-pyramid=none:keyint=6:direct=spatial"],
    "high10": ["-profile:v", "high10", "-pix_fmt", "yuv420p10le", "-x264-params", "keyint=4"],
    "high_cqm": ["-profile:v", "high", "-x264-params",
                 "slices=3:8x8dct=1:cqm=jvt:bframes=3:b-adapt=0:ref=3:b-pyramid=normal:keyint=8:direct=temporal:weightb=1"],
    "vui_full": ["-profile:v", "main", "-x264-params",
                 "sar=7:5:videoformat=pal:fullrange=on:colorprim=bt709:transfer=bt709:colormatrix=bt709:"
                 "chromaloc=1:nal-hrd=vbr:vbv-maxrate=500:vbv-bufsize=1000:pic-struct=1:slices=2:"
                 "bframes=2:b-adapt=0:ref=3:keyint=4"],
    "errors_base": ["-profile:v", "main", "-x264-params",
                    "slices=2:ref=3:bframes=2:b-adapt=0:weightp=2:b-pyramid=none:keyint=6:direct=spatial"],
}


def make_stream(build, name, frames=None):
    frames = frames or FRAMES.get(name, 8)
    if name in DERIVED:
        return DERIVED[name](build)
    path = os.path.join(build, f"{name}.264")
    if name == "poc1" and not os.path.exists(path):
        make_poc1(build, path)
    if not os.path.exists(path):
        cmd = ["ffmpeg", "-hide_banner", "-loglevel", "error", "-nostdin", "-f", "lavfi", "-i",
               "testsrc=size=176x144:rate=25", "-frames:v", str(frames), "-pix_fmt", "yuv420p",
               "-c:v", "libx264"] + STREAMS[name] + ["-y", path]
        # A later -pix_fmt in the stream options overrides the default one
        subprocess.run(cmd, check=True)
    return path


# The header error case needs more slices than the default eight frames give
FRAMES = {"errors_base": 40}


def make_poc1(build, path):
    """The baseline stream with its SPS rewritten to POC type 1 (slice headers stay valid)."""
    base = make_stream(build, "baseline")
    traced = nc.load_stream(base)
    sps = next(n for n in traced if n.type == 7)
    new_bits = (nc.ue_code(1) + "1" + nc.se_code(-1) + nc.se_code(0) + nc.ue_code(3) +
                nc.se_code(1) + nc.se_code(3) + nc.se_code(2))
    raw = rewrite_field(sps, "pic_order_cnt_type", new_bits)
    out = [raw if (n and (n[0] & 31) == 7) else n for n in all_nals(base)]
    with open(path, "wb") as f:
        f.write(nc.annexb(out))


def derived_stream(build, name, base, rewrite):
    """A stream made from another by rewriting its parameter set NAL units."""
    path = os.path.join(build, f"{name}.264")
    if not os.path.exists(path):
        traced = {n.raw: n for n in nc.load_stream(make_stream(build, base)) if n.type in (7, 8)}
        out = [rewrite(traced[n]) if n in traced else n for n in all_nals(make_stream(build, base))]
        with open(path, "wb") as f:
            f.write(nc.annexb(out))
    return path


def field_pos(nal, name):
    return next((pos, bits) for pos, fname, bits, _ in nal.fields if fname == name)


def no_vui(nal):
    """An SPS at level 1.0 and cut before its VUI, so the DPB size comes from H.264 Table A-1."""
    if nal.type != 7:
        return nal.raw
    text = nc.bits_of(nc.to_rbsp(nal.raw))
    level, _ = field_pos(nal, "level_idc")
    vui, _ = field_pos(nal, "vui_parameters_present_flag")
    body = text[:level] + "00001010" + text[level + 8:vui] + "0" + "1"
    return nc.add_ep(nc.from_bits(body))


def l1_default_31(nal):
    """A PPS with num_ref_idx_l1_default_active_minus1 at its largest value, 31."""
    return rewrite_field(nal, "num_ref_idx_l1_default_active_minus1", nc.ue_code(31)) if nal.type == 8 else nal.raw


# Streams derived from the ffmpeg ones: main_b without VUI at level 1.0 (MaxDpbFrames 4), and
# main_b with a PPS whose list 1 default is 32 entries
DERIVED = {
    "no_vui": lambda b: derived_stream(b, "no_vui", "main_b", no_vui),
    "l1_default_31": lambda b: derived_stream(b, "l1_default_31", "main_b", l1_default_31),
}


def all_nals(path):
    return [n for n in nc.split_annexb(open(path, "rb").read()) if n]


def au_jobs(nals, ctx, first_job, tag):
    """Group NAL units into DECODE jobs of whole access units."""
    groups = nc.au_groups(nals)
    jobs = []
    for k, g in enumerate(groups):
        data = nc.annexb(g) + (b"\x00\x00" if k % 3 == 1 else b"")
        jobs.append((JOB_DECODE, ctx, (first_job + k) % 16, tag + k, data))
    return jobs


def rewrite_field(nal, name, new_bits):
    """Replace one traced field of a NAL unit and re-apply emulation prevention."""
    for pos, fname, bits, _ in nal.fields:
        if fname == name:
            text = nc.bits_of(nc.to_rbsp(nal.raw))
            body = text[:pos] + new_bits + text[pos + len(bits):]
            return nc.add_ep(nc.from_bits(body))
    raise KeyError(name)


def open_job(ctx, job):
    return (JOB_OPEN, ctx, job, 0, b"")


def case_clean(build, name):
    path = make_stream(build, name)
    traced = nc.load_stream(path)
    jobs = [open_job(0, 0)] + au_jobs(all_nals(path), 0, 1, 100)
    return jobs, {0: nc.expectations(traced)}


def case_file(path):
    """A stream from the project's test cases on context 3."""
    traced = nc.load_stream(path)
    jobs = [open_job(3, 0)] + au_jobs(all_nals(path), 3, 1, 400)
    return jobs, {3: nc.expectations(traced)}


def case_two_ctx(build):
    a = make_stream(build, "baseline")
    b = make_stream(build, "main_b")
    ja = au_jobs(all_nals(a), 0, 1, 100)
    jb = au_jobs(all_nals(b), 1, 9, 200)
    jobs = [open_job(0, 0), open_job(1, 8)]
    for k in range(max(len(ja), len(jb))):
        if k < len(ja):
            jobs.append(ja[k])
        if k < len(jb):
            jobs.append(jb[k])
    return jobs, {0: nc.expectations(nc.load_stream(a)), 1: nc.expectations(nc.load_stream(b))}


def case_damaged(build):
    path = make_stream(build, "main_b")
    traced = nc.load_stream(path)
    out = []
    bad = set()
    sps0 = next(n for n in traced if n.type == 7)
    vcl_seen = 0
    damaged_done = False
    for n in traced:
        if n.type in nc.VCL_TYPES:
            vcl_seen += 1
            # Truncate one slice inside its header
            if vcl_seen == 4:
                cut = nc.Nal(n.raw[:3], n.fields)
                cut.type = n.type
                bad.add(len(out))
                out.append(cut)
                continue
            # Slice QP out of range
            if vcl_seen == 7:
                raw = rewrite_field(n, "slice_qp_delta", nc.se_code(40))
                bad.add(len(out))
                out.append(nc.Nal(raw, n.fields))
                continue
            # An IDR picture is preceded by a clean SPS repeat
            if n.type == 5 and damaged_done and n.get("first_mb_in_slice") == 0:
                out.append(sps0)
        out.append(n)
        # A damaged SPS repeat after the second slice: other frame size, same id
        if n.type in nc.VCL_TYPES and vcl_seen == 2 and not damaged_done:
            raw = rewrite_field(sps0, "pic_width_in_mbs_minus1", nc.ue_code(5))
            dmg = nc.Nal(raw, sps0.fields)
            dmg.damaged = True
            out.append(dmg)
            damaged_done = True
            # A NAL unit with forbidden_zero_bit set and a data partition are skipped
            for raw in (bytes([0x85, 0x88, 0x84]), bytes([0x02, 0xFF, 0x00, 0x00, 0x03, 0x01])):
                skip = nc.Nal(raw, [])
                skip.skipped = True
                out.append(skip)
    stream = [n.raw for n in out]
    jobs = [open_job(0, 0)] + au_jobs(stream, 0, 1, 300)
    kept = [n for n in out if not getattr(n, "skipped", False)]
    bad_kept = {kept.index(out[i]) for i in bad}
    case_damaged.kept = kept
    case_damaged.bad = bad_kept
    return jobs, {0: nc.expectations(kept, bad_kept, nc.au_groups(stream))}


def case_padding(build):
    """main_b (CABAC) with cabac_zero_word padding after slices: 1 word, 40 words and 3,000 words."""
    path = make_stream(build, "main_b")
    out = []
    vcl_seen = 0
    for n in nc.load_stream(path):
        if n.type in nc.VCL_TYPES:
            vcl_seen += 1
            words = (0, 1, 40, 3000)[vcl_seen % 4]
            n = nc.Nal(n.raw + b"\x00\x00\x03" * words, n.fields)
        out.append(n)
    jobs = [open_job(0, 0)] + au_jobs([n.raw for n in out], 0, 1, 700)
    return jobs, {0: nc.expectations(out)}


def case_reset(build):
    """main_b is cut by a reset in mid-traffic; baseline then decodes from a fresh OPEN."""
    a = make_stream(build, "main_b")
    b = make_stream(build, "baseline")
    jobs = [open_job(0, 0)] + au_jobs(all_nals(a), 0, 1, 100) + [None]
    jobs += [open_job(0, 0)] + au_jobs(all_nals(b), 0, 1, 200)
    return jobs, {0: nc.expectations(nc.load_stream(b))}


def rewrite_fields(nal, changes):
    """Replace several traced fields of a NAL unit at once, last field first, so that the bit
    positions of the earlier fields stay valid."""
    text = nc.bits_of(nc.to_rbsp(nal.raw))
    found = {fname: (pos, bits) for pos, fname, bits, _ in nal.fields}
    for name in sorted(changes, key=lambda field: -found[field][0]):
        pos, bits = found[name]
        text = text[:pos] + changes[name] + text[pos + len(bits):]
    return nc.add_ep(nc.from_bits(text))


def has(nal, name, value=None):
    return any(fname == name and (value is None or fvalue == value)
               for _, fname, _, fvalue in nal.fields)


def copy_bits(nal, first, last):
    """The bits of a NAL unit from the start of field first up to the start of field last."""
    text = nc.bits_of(nc.to_rbsp(nal.raw))
    return text[field_pos(nal, first)[0]:field_pos(nal, last)[0]]


def vui_more(nal):
    """The vui_full SPS with an extended SAR, overscan information, and its HRD parameters moved
    from NAL to VCL, so that the buffering period and timing SEI still parse."""
    if nal.type != 7:
        return nal.raw
    hrd = copy_bits(nal, "cpb_cnt_minus1", "vcl_hrd_parameters_present_flag")
    text = nc.bits_of(nc.to_rbsp(nal.raw))
    start = field_pos(nal, "nal_hrd_parameters_present_flag")[0]
    end = field_pos(nal, "vcl_hrd_parameters_present_flag")[0] + 1
    text = text[:start] + "0" + "1" + hrd + text[end:]
    moved = nc.Nal(nc.add_ep(nc.from_bits(text)), [f for f in nal.fields if f[0] < start])
    return rewrite_fields(moved, {
        "aspect_ratio_idc": "11111111" + f"{7:016b}" + f"{5:016b}",
        "overscan_info_present_flag": "11",
    })


DERIVED["vui_more"] = lambda b: derived_stream(b, "vui_more", "vui_full", vui_more)

ue, se = nc.ue_code, nc.se_code


def is_p(nal):
    return nal.get("slice_type") % 5 == 0


def is_b(nal):
    return nal.get("slice_type") % 5 == 1


# Slice header rewrites, each applied to the next slice that can carry it. Every one must make
# the slice bad, from the range rules of doc/nal.rst.
SLICE_ERRORS = [
    (lambda n: True, {"slice_type": ue(3)}),
    (lambda n: True, {"slice_type": ue(10)}),
    (lambda n: True, {"pic_parameter_set_id": ue(256)}),
    (lambda n: True, {"pic_parameter_set_id": ue(5)}),
    (lambda n: True, {"pic_parameter_set_id": ue(9)}),
    (lambda n: True, {"pic_parameter_set_id": ue(10)}),
    (lambda n: True, {"first_mb_in_slice": ue(40000)}),
    (lambda n: n.get("first_mb_in_slice") > 0, {"first_mb_in_slice": ue(5000)}),
    (lambda n: n.type == 5, {"idr_pic_id": ue(70000)}),
    (lambda n: n.type == 5, {"frame_num": "0001"}),
    (lambda n: has(n, "num_ref_idx_l0_active_minus1"), {"num_ref_idx_l0_active_minus1": ue(16)}),
    (lambda n: has(n, "num_ref_idx_l1_active_minus1"), {"num_ref_idx_l1_active_minus1": ue(16)}),
    (lambda n: has(n, "ref_pic_list_modification_flag_l0"),
     {"ref_pic_list_modification_flag_l0": "1" + ue(4)}),
    (lambda n: has(n, "ref_pic_list_modification_flag_l0"),
     {"ref_pic_list_modification_flag_l0": "1" + ue(0) + ue(1000)}),
    (lambda n: has(n, "ref_pic_list_modification_flag_l0"),
     {"ref_pic_list_modification_flag_l0": "1" + (ue(0) + ue(0)) * 3 + ue(3)}),
    (lambda n: has(n, "ref_pic_list_modification_flag_l1"),
     {"ref_pic_list_modification_flag_l1": "1" + ue(2) + ue(40)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + ue(7)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + ue(1) + ue(1000)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + ue(2) + ue(40)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + ue(6) + ue(20)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + ue(4) + ue(20)}),
    (lambda n: has(n, "adaptive_ref_pic_marking_mode_flag"),
     {"adaptive_ref_pic_marking_mode_flag": "1" + (ue(1) + ue(0)) * 33 + ue(0)}),
    (lambda n: has(n, "cabac_init_idc"), {"cabac_init_idc": ue(3)}),
    (lambda n: True, {"disable_deblocking_filter_idc": ue(3)}),
    (lambda n: True, {"slice_alpha_c0_offset_div2": se(7)}),
    (lambda n: True, {"slice_beta_offset_div2": se(-7)}),
    (lambda n: has(n, "luma_log2_weight_denom"), {"luma_log2_weight_denom": ue(8)}),
    (lambda n: has(n, "chroma_log2_weight_denom"), {"chroma_log2_weight_denom": ue(8)}),
    (lambda n: has(n, "luma_weight_l0_flag[0]", 0),
     {"luma_weight_l0_flag[0]": "1" + se(200) + se(0)}),
    (lambda n: has(n, "luma_weight_l0_flag[0]", 0),
     {"luma_weight_l0_flag[0]": "1" + se(1) + se(200)}),
    (lambda n: has(n, "chroma_weight_l0_flag[0]", 0),
     {"chroma_weight_l0_flag[0]": "1" + se(200) + se(0)}),
    (lambda n: has(n, "chroma_weight_l0_flag[0]", 0),
     {"chroma_weight_l0_flag[0]": "1" + se(1) + se(200)}),
]


def ps_errors(sps, pps):
    """Parameter set NAL units that must be dropped, or stored as unusable, with the flag that
    tells the expectations to skip them. They keep the traced fields of the clean set."""
    out = []

    def add(nal, raw, damaged):
        copy = nc.Nal(raw, nal.fields)
        copy.damaged = damaged
        out.append(copy)

    # SPS 0 repeats with a field out of range, dropped
    for changes in (
        {"log2_max_pic_order_cnt_lsb_minus4": ue(13)},
        {"max_num_ref_frames": ue(17)},
        {"pic_width_in_mbs_minus1": ue(256)},
        {"pic_height_in_map_units_minus1": ue(144)},
        {"frame_cropping_flag": "1" + ue(5000) + ue(0) * 3},
        {"frame_cropping_flag": "1" + ue(0) + ue(5000) + ue(0) * 2},
        {"frame_cropping_flag": "1" + ue(0) * 2 + ue(5000) + ue(0)},
        {"frame_cropping_flag": "1" + ue(0) * 3 + ue(5000)},
        {"chroma_loc_info_present_flag": "1" + ue(6) + ue(0)},
        {"chroma_loc_info_present_flag": "1" + ue(0) + ue(6)},
        {"nal_hrd_parameters_present_flag": "1" + ue(32)},
        {"max_bytes_per_pic_denom": ue(17)},
        {"max_bits_per_mb_denom": ue(17)},
        {"log2_max_mv_length_horizontal": ue(17)},
        {"log2_max_mv_length_vertical": ue(17)},
        {"max_num_reorder_frames": ue(17)},
        {"max_dec_frame_buffering": ue(17)},
        {"max_dec_frame_buffering": ue(0)},
    ):
        add(sps, rewrite_fields(sps, changes), True)

    # SPS 7 and 32 out of range in fields that the slice lookahead reads, dropped
    for changes in (
        {"seq_parameter_set_id": ue(32)},
        {"seq_parameter_set_id": ue(7), "log2_max_frame_num_minus4": ue(13)},
        {"seq_parameter_set_id": ue(7), "pic_order_cnt_type": ue(3)},
        {"seq_parameter_set_id": ue(7), "pic_order_cnt_type": ue(1) + "0" + se(0) + se(0) + ue(256),
         "log2_max_pic_order_cnt_lsb_minus4": ""},
    ):
        add(sps, rewrite_fields(sps, changes), True)

    # SPS 5 of the Extended profile, stored as unusable
    add(sps, rewrite_fields(sps, {"profile_idc": f"{88:08b}", "seq_parameter_set_id": ue(5)}), True)

    # PPS 0 repeats with a field out of range, dropped
    for changes in (
        {"pic_parameter_set_id": ue(256)},
        {"num_slice_groups_minus1": ue(8)},
        {"num_ref_idx_l0_default_active_minus1": ue(32)},
        {"num_ref_idx_l1_default_active_minus1": ue(32)},
        {"weighted_bipred_idc": "11"},
        {"pic_init_qp_minus26": se(26)},
        {"pic_init_qs_minus26": se(-27)},
        {"chroma_qp_index_offset": se(13)},
        {"pic_parameter_set_id": ue(6), "seq_parameter_set_id": ue(32)},
    ):
        add(pps, rewrite_fields(pps, changes), False)

    # PPS 9 with slice groups and PPS 10 on the Extended profile SPS, both unusable
    add(pps, rewrite_fields(pps, {"pic_parameter_set_id": ue(9), "num_slice_groups_minus1": ue(1) + ue(0) + ue(0) + ue(0)}), False)
    add(pps, rewrite_fields(pps, {"pic_parameter_set_id": ue(10), "seq_parameter_set_id": ue(5)}), False)
    return out


def case_header_errors(build):
    """Slices whose headers break one range rule each, and parameter sets out of range."""
    traced = nc.load_stream(make_stream(build, "errors_base"))
    sps = next(n for n in traced if n.type == 7)
    pps = next(n for n in traced if n.type == 8)
    out = []
    bad = set()
    pending = list(SLICE_ERRORS)
    vcl_seen = 0
    for n in traced:
        if n.type in nc.VCL_TYPES:
            vcl_seen += 1
            rule = next((r for r in pending if vcl_seen > 2 and r[0](n) and all(has(n, f) for f in r[1])), None)
            if rule is not None:
                pending.remove(rule)
                bad.add(len(out))
                out.append(nc.Nal(rewrite_fields(n, rule[1]), n.fields))
                continue
        out.append(n)
        if n.type in nc.VCL_TYPES and vcl_seen == 2:
            out += ps_errors(sps, pps)
    if pending:
        raise RuntimeError(f"{len(pending)} slice header errors found no slice to carry them")
    stream = [n.raw for n in out]
    jobs = [open_job(0, 0)] + au_jobs(stream, 0, 1, 800)
    return jobs, {0: nc.expectations(out, bad, nc.au_groups(stream))}


CASES = [
    ("baseline", lambda b: case_clean(b, "baseline")),
    ("poc1", lambda b: case_clean(b, "poc1")),
    ("main_b", lambda b: case_clean(b, "main_b")),
    ("high_cqm", lambda b: case_clean(b, "high_cqm")),
    ("two_ctx", case_two_ctx),
    ("damaged", case_damaged),
    ("padding", case_padding),
    ("no_vui", lambda b: case_clean(b, "no_vui")),
    ("l1_default_31", lambda b: case_clean(b, "l1_default_31")),
    ("reset", case_reset),
    ("header_gap", lambda b: case_clean(b, "main_b")),
    ("vui_full", lambda b: case_clean(b, "vui_full")),
    ("vui_more", lambda b: case_clean(b, "vui_more")),
    ("header_errors", case_header_errors),
]

OWN_CASES = [name for name, _ in CASES]
CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
# NAL_STREAMS="name ..." runs only the named streams of the test cases after the own cases
STREAM_NAMES = os.environ.get("NAL_STREAMS", "").split()
if os.path.isdir(CASE_DIR):
    # The 1080p performance streams run through the whole decoder in make perf instead
    for stream_name in sorted(os.listdir(CASE_DIR)):
        if STREAM_NAMES and stream_name[:-4] not in STREAM_NAMES:
            continue
        if stream_name.endswith(".264") and not stream_name.startswith("perf_"):
            CASES.append((stream_name[:-4], lambda b, p=os.path.join(CASE_DIR, stream_name): case_file(p)))

SEEDS = [1, 2]
# Cases whose stand-in picture manager rejects every n-th good slice
REJECT_EVERY = {"main_b": 3, "two_ctx": 4}
# Cases whose stream beats end after each NAL header byte and then stall
HEADER_GAP = {"header_gap": 40}


def main():
    build = sys.argv[1]
    only = sys.argv[2:]
    sim = os.path.join(build, "obj", "tb_nal")
    passed = failed = 0
    xfail = set()
    xfail_path = os.path.join(os.path.dirname(__file__), "..", "xfail.txt")
    if os.path.exists(xfail_path):
        for line in open(xfail_path):
            if line.strip() and not line.startswith("#"):
                xfail.add(line.split()[0])
    for name, make in CASES:
        if only and name not in only:
            continue
        # Stream files run once, with random beat sizes and backpressure
        for seed in (SEEDS if name in OWN_CASES else SEEDS[1:]):
            case_id = f"nal.{name}.s{seed}"
            try:
                jobs, expected = make(build)
                stim = os.path.join(build, f"{name}.s{seed}.stim")
                log = os.path.join(build, f"{name}.s{seed}.log")
                nc.write_stim(stim, jobs)
                ready = 100 if seed == 1 else 60
                run = subprocess.run([sim, f"+stim={stim}", f"+log={log}", f"+seed={seed}",
                                      f"+reset_at={1500 * seed}",
                                      f"+ready={ready}", f"+random_beats={seed - 1}",
                                      f"+reject_every={REJECT_EVERY.get(name, 0)}",
                                      f"+header_gap={HEADER_GAP.get(name, 0)}",
                                      f"+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                                     capture_output=True, text=True, timeout=300)
                errors = []
                if run.returncode != 0:
                    errors.append(f"simulation exited with {run.returncode}: {run.stderr[-300:]}")
                if "%Error" in run.stdout or "%Error" in run.stderr:
                    errors.append("assertion or error in simulation")
                got = nc.parse_log(log)
                for ctx, exp in expected.items():
                    errors += nc.compare(exp, got.get(ctx, []), f"ctx {ctx}")
            except Exception as exc:  # a case that cannot run fails
                errors = [f"case could not run: {exc}"]
            if errors:
                for e in errors[:10]:
                    print(f"  {e}")
                if case_id in xfail:
                    print(f"{case_id}: known issue")
                    passed += 1
                else:
                    print(f"{case_id}: FAILED")
                    failed += 1
            else:
                print(f"{case_id}: passed")
                passed += 1
            sys.stdout.flush()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
