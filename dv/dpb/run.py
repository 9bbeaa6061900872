#!/usr/bin/env python3
"""ntv_dpb cases against the reference model"""
import os
import subprocess
import sys

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "nal"))
import nal_check as nc  # noqa: E402
import run as nal_run  # noqa: E402

JOB_OPEN, JOB_DECODE, JOB_FLUSH = 0, 1, 2
REC_PIC, REC_SLICE, REC_MB, REC_CONCEAL, REC_END, REC_ABORT = 1, 2, 3, 4, 5, 6
DPB_KINDS = (REC_PIC, REC_SLICE, REC_CONCEAL, REC_END, REC_ABORT)
STATUS = {"OK": 0, "CONCEALED": 1, "BUS_ERROR": 2, "TIMEOUT": 3, "ABORTED": 4, "UNSUPPORTED": 5,
          "BAD_COMMAND": 6}
SLOT_BYTES = 0x10_0000
# Job numbers differ between the model and the testbench, so the job field of a picture record is masked
PIC_JOB_MASK = ~(0xF << 56)


def field(value, low, width, signed=False):
    v = (value >> low) & ((1 << width) - 1)
    return v - (1 << width) if signed and v >> (width - 1) else v


def pic_summary(word):
    return (f"slot={field(word, 60, 5)} serial={field(word, 82, 16)} "
            f"poc={field(word, 98, 32, True)}/{field(word, 130, 32, True)} frame_num={field(word, 16, 32)}")


def entry_summary(value):
    if not field(value, 85, 1):
        return "-"
    flags = "L" * field(value, 88, 1) + "S" * field(value, 89, 1) + "E" * field(value, 90, 1)
    parity = ("", "t", "b", "?")[field(value, 86, 2)]
    return f"{field(value, 0, 32, True)}@{field(value, 80, 5)}{parity}{flags}"


def split_records(words):
    """Group (ctx, first, value) words into records."""
    records = []
    for ctx, first, value in words:
        if first or not records:
            records.append((ctx, [value]))
        else:
            records[-1][1].append(value)
    return records


def model_ring(path):
    data = open(path, "rb").read() if os.path.exists(path) else b""
    words = [int.from_bytes(data[i:i + 32], "little") for i in range(0, len(data), 32)]
    records = []
    k = 0
    while k < len(words):
        length = max(1, field(words[k], 8, 8))
        records.append(words[k:k + length])
        k += length
    return records


def run_model(build, case, jobs, slots=16):
    """Write the jobs as a command script, run ntv_model and read its results."""
    work = os.path.join(build, "model", case)
    os.makedirs(work, exist_ok=True)
    lines = []
    for n, (kind, ctx, _, tag, data) in enumerate(jobs):
        if kind == JOB_OPEN:
            lines.append(f"OPEN ctx={ctx} dpb={0x20_0000_0000 + ctx * 0x400_0000:#x} slots={slots} "
                         f"slot_size={SLOT_BYTES:#x} ibuf={0x10_0000_0000 + ctx * 0x100_0000:#x} "
                         f"ibuf_len=16M tag={tag}")
        elif kind == JOB_DECODE:
            path = os.path.join(work, f"job{n}.264")
            with open(path, "wb") as f:
                f.write(data)
            lines.append(f"DECODE ctx={ctx} file={os.path.abspath(path)} tag={tag}")
        elif kind == JOB_FLUSH:
            lines.append(f"FLUSH ctx={ctx} tag={tag}")
    script = os.path.join(work, "commands.txt")
    with open(script, "w") as f:
        f.write("\n".join(lines) + "\n")
    run = subprocess.run([os.path.join(build, "ntv_model"), script, work], capture_output=True, text=True,
                         timeout=300)
    if run.returncode != 0:
        raise RuntimeError(f"ntv_model failed: {(run.stdout + run.stderr)[-300:]}")
    pics, dones = [], {}
    for line in open(os.path.join(work, "completions.txt")):
        parts = line.split()
        kv = dict(p.split("=", 1) for p in parts[1:])
        if parts[0] == "PIC":
            pics.append(kv)
        elif parts[0] == "DONE":
            dones[int(kv["tag"])] = kv
    contexts = {j[1] for j in jobs}
    rings = {c: model_ring(os.path.join(work, f"records_ctx{c}.bin")) for c in contexts}
    return {"pics": pics, "dones": dones, "rings": rings}


def model_slice_mbs(expected, jobs, bad_from_end=False):
    """Macroblock records after each of the model's slice records, in the order the jobs send the slices.
    With bad_from_end, every slice of a picture whose end record counts all its slices bad is reported
    bad, as -(count + 1); a picture with only some slices bad cannot be told apart and fails the case."""
    counts = {}
    for c, ring in expected["rings"].items():
        counts[c] = []
        first = 0
        for rec in ring:
            kind = field(rec[0], 0, 8)
            if kind == REC_PIC:
                first = len(counts[c])
            elif kind == REC_SLICE:
                counts[c].append(0)
            elif kind == REC_MB and counts[c]:
                counts[c][-1] += 1
            elif kind == REC_END and bad_from_end:
                slices = len(counts[c]) - first
                bad = field(rec[0], 64, 16)
                if bad not in (0, slices):
                    raise RuntimeError(f"context {c}: {bad} of {slices} slices of a picture are bad")
                if bad:
                    counts[c][first:] = [-n - 1 for n in counts[c][first:]]
    ordered = []
    for kind, ctx, _, _, data in jobs:
        if kind == JOB_DECODE:
            vcl = sum(1 for n in nc.split_annexb(data) if n and (n[0] & 31) in nc.VCL_TYPES)
            ordered += counts[ctx][:vcl]
            counts[ctx] = counts[ctx][vcl:]
    return ordered


def parse(log):
    out = {"recw": [], "pics": [], "dones": [], "descs": [], "fences": 0, "timeout": False, "orphans": 0,
           "early": []}
    for line in open(log):
        parts = line.split()
        if not parts:
            continue
        kv = dict(p.split("=", 1) for p in parts[1:] if "=" in p)
        if parts[0] == "RECW":
            out["recw"].append((int(kv["ctx"]), kv["first"] == "1", int(kv["data"], 16)))
        elif parts[0] == "PIC":
            out["pics"].append(kv)
        elif parts[0] == "DONE":
            out["dones"].append(kv)
        elif parts[0] == "DESC":
            out["descs"].append(kv)
        elif parts[0] == "FENCE":
            out["fences"] += 1
        elif parts[0] == "TIMEOUT":
            out["timeout"] = True
        elif parts[0] == "ORPHAN":
            out["orphans"] += 1
        elif parts[0] == "EARLY_PIC":
            out["early"].append(kv)
        elif parts[0] == "ABORT":
            out["abort"] = kv
    return out


END_MB_LOW = 139
END_VALID_BIT = 155


def rule_ends(jobs, ctx):
    """(first_mb, end_mb_valid, end_mb) of every slice NAL unit of a context, job by job, from the
    lookahead rule; the reference model does not write these two fields yet."""
    out = []
    facts, pps_sps = {}, {}
    for kind, c, _, _, data in jobs:
        if kind != JOB_DECODE or c != ctx:
            continue
        nals = [n for n in nc.split_annexb(data) if n]
        ends = nc.lookahead_ends(nals, facts, pps_sps)
        slices = [n for n in nals if not n[0] & 0x80 and (n[0] & 31) in nc.VCL_TYPES]
        for raw, (valid, end_mb) in zip(slices, ends):
            try:
                first_mb = nc.BitReader(raw).ue()
            except EOFError:
                first_mb = -1
            out.append((first_mb, valid, end_mb))
    return out


def with_rule_ends(ring, ends):
    """The model's records with the slice end fields of each slice record taken from the rule. A slice
    record is matched to the next slice NAL unit with its first macroblock; dropped slices have none."""
    out = []
    pending = list(ends)
    mask = ((1 << 17) - 1) << END_MB_LOW
    for rec in ring:
        if field(rec[0], 0, 8) == REC_SLICE:
            first_mb = field(rec[0], 64, 16)
            while pending and pending[0][0] != first_mb:
                pending.pop(0)
            valid, end_mb = pending.pop(0)[1:] if pending else (0, 0)
            word0 = (rec[0] & ~mask) | (end_mb << END_MB_LOW) | (valid << END_VALID_BIT)
            rec = [word0] + rec[1:]
        out.append(rec)
    return out


def compare_records(ctx, expected, got):
    """The model's picture-management records of one context against the ones ntv_dpb wrote."""
    errors = []
    want = [r for r in expected if field(r[0], 0, 8) in DPB_KINDS]
    if len(got) != len(want):
        errors.append(f"ctx {ctx}: {len(got)} records, expected {len(want)}")
    for k, (e, g) in enumerate(zip(want, got)):
        kind = field(e[0], 0, 8)
        where = f"ctx {ctx} record {k} (kind {kind})"
        if field(g[0], 0, 8) != kind or len(g) != len(e):
            errors.append(f"{where}: got kind {field(g[0], 0, 8)} with {len(g)} words")
            break
        if kind == REC_PIC:
            if (e[0] & PIC_JOB_MASK) != (g[0] & PIC_JOB_MASK):
                errors.append(f"{where}: picture {pic_summary(g[0])}, expected {pic_summary(e[0])}")
        elif kind == REC_SLICE:
            for w in range(len(e)):
                if e[w] == g[w]:
                    continue
                if 8 <= w < 40:
                    lst, idx = (w - 8) // 16, 2 * ((w - 8) % 16)
                    pair = [(v & ((1 << 128) - 1), v >> 128) for v in (e[w], g[w])]
                    errors.append(f"{where}: list {lst} entries {idx}-{idx + 1} "
                                  f"{entry_summary(pair[1][0])} {entry_summary(pair[1][1])}, expected "
                                  f"{entry_summary(pair[0][0])} {entry_summary(pair[0][1])}")
                else:
                    errors.append(f"{where}: word {w} {g[w]:064x}, expected {e[w]:064x}")
        elif e != g:
            errors.append(f"{where}: {g[0]:064x}, expected {e[0]:064x}")
    return errors


def check_descriptors(got):
    """Every PIC entry must follow a descriptor of its slot with the same POC."""
    errors = []
    latest = {}
    # Replay both kinds in log order
    order = [(item["_line"], kind, item) for kind, key in (("DESC", "descs"), ("PIC", "pics"))
             for item in got[key]]
    for _, kind, item in sorted(order, key=lambda x: x[0]):
        slot = (item["ctx"], item["slot"])
        if kind == "DESC":
            latest[slot] = item
        elif slot not in latest:
            errors.append(f"PIC ctx={item['ctx']} slot={item['slot']} has no descriptor")
        elif latest[slot]["poc"] != item["poc"]:
            errors.append(f"PIC ctx={item['ctx']} slot={item['slot']} poc={item['poc']}: "
                          f"descriptor poc={latest[slot]['poc']}")
    return errors


def simulate(build, sim, case, seed, jobs, mbs, fence_at=0, fence_ctx=0, slots=16, extra=()):
    stim = os.path.join(build, f"{case}.s{seed}.stim")
    mbs_path = os.path.join(build, f"{case}.mbs")
    log = os.path.join(build, f"{case}.s{seed}.log")
    nc.write_stim(stim, jobs)
    with open(mbs_path, "w") as f:
        f.write("\n".join(f"C {c[0]} {c[1]}" if isinstance(c, tuple) else str(c) for c in mbs) + "\n")
    run = subprocess.run([sim, f"+stim={stim}", f"+mbs={mbs_path}", f"+log={log}", f"+seed={seed}",
                          f"+fence_at={fence_at}", f"+fence_ctx={fence_ctx}", f"+slots={slots}",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *extra],
                         capture_output=True, text=True, timeout=300)
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        raise RuntimeError(f"simulation failed: {(run.stdout + run.stderr)[-300:]}")
    got = parse(log)
    # Keep the log order of descriptors and PIC entries
    line_no = 0
    descs = iter(got["descs"])
    pics = iter(got["pics"])
    for line in open(log):
        line_no += 1
        if line.startswith("DESC "):
            next(descs)["_line"] = line_no
        elif line.startswith("PIC "):
            next(pics)["_line"] = line_no
    return got


def pic_key(kv):
    return (int(kv["ctx"]), int(kv["tag"]), int(kv["slot"]), int(kv["poc"]), int(kv["errmb"]))


def compare(jobs, expected, got, contexts):
    errors = []
    if got["timeout"]:
        errors.append("testbench timed out")
    if got["orphans"]:
        errors.append(f"{got['orphans']} slice data runs without a slice record")

    # Ring records
    records = split_records(got["recw"])
    for c in contexts:
        mine = [r for ctx, r in records if ctx == c]
        errors += compare_records(c, with_rule_ends(expected["rings"][c], rule_ends(jobs, c)), mine)

    # PIC entries, in order within each context
    for c in contexts:
        want = [pic_key(p) for p in expected["pics"] if int(p["ctx"]) == c]
        have = [pic_key(p) for p in got["pics"] if int(p["ctx"]) == c]
        if want != have:
            errors.append(f"ctx {c}: PIC (tag, slot, poc, errmb) {[h[1:] for h in have]}, "
                          f"expected {[w[1:] for w in want]}")
    errors += check_descriptors(got)
    for e in got["early"]:
        errors.append(f"PIC ctx={e['ctx']} slot={e['slot']} before the response of {e['open']} descriptor writes")

    # Job results, matched to the jobs by job number in issue order
    pending = list(jobs)
    for d in got["dones"]:
        match = next((j for j in pending if j[2] == int(d["job"])), None)
        if match is None:
            errors.append(f"result for job {d['job']} without a job")
            continue
        pending.remove(match)
        if match[1] not in contexts:
            continue
        want = expected["dones"].get(match[3])
        have = (int(d["status"]), int(d["slices"]), int(d["bad"]))
        if want is None:
            errors.append(f"tag {match[3]}: no DONE from the model")
        elif have != (STATUS[want["status"]], int(want["slices"]), int(want["bad_slices"])):
            errors.append(f"tag {match[3]}: DONE status/slices/bad {have}, expected "
                          f"{want['status']} {want['slices']} {want['bad_slices']}")
    for j in pending:
        if j[1] in contexts:
            errors.append(f"tag {j[3]}: no result")
    return errors


def numbered(jobs):
    """Job numbers reused in turn as the host hands them out, and a distinct tag per command."""
    return [(kind, ctx, k % 16, k + 1, data) for k, (kind, ctx, _, _, data) in enumerate(jobs)]


def two_ctx_jobs(build):
    streams = {0: nal_run.make_stream(build, "baseline"), 1: nal_run.make_stream(build, "main_b")}
    per_ctx = {0: nal_run.au_jobs(nal_run.all_nals(streams[0]), 0, 1, 100),
               1: nal_run.au_jobs(nal_run.all_nals(streams[1]), 1, 8, 200)}
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(1, 7)]
    for k in range(max(len(j) for j in per_ctx.values())):
        for c in (0, 1):
            if k < len(per_ctx[c]):
                jobs.append(per_ctx[c][k])
    jobs += [(JOB_FLUSH, 0, 0, 0, b""), (JOB_FLUSH, 1, 0, 0, b"")]
    return numbered(jobs)


def run_fence(build, sim, seed):
    """Context 1 is reset in mid-stream; context 0 must decode and output as without it."""
    jobs = two_ctx_jobs(build)
    expected = run_model(build, "two_ctx", jobs)
    got = simulate(build, sim, "fence", seed, jobs, model_slice_mbs(expected, jobs),
                   fence_at=6000 * seed, fence_ctx=1)
    errors = []
    if got["fences"] != 1:
        errors.append(f"{got['fences']} fences completed, expected 1")
    errors += compare(jobs, expected, got, {0})
    return errors


def run_fence_alloc(build, sim, seed):
    """Context 1 is reset while its new picture waits for a free slot behind a slow back end;
    its slice must be rejected and context 0 must decode and output as without the reset."""
    jobs = two_ctx_jobs(build)
    expected = run_model(build, "two_ctx", jobs)
    got = simulate(build, sim, "fence_alloc", seed, jobs, model_slice_mbs(expected, jobs),
                   fence_ctx=1, slots=6, extra=("+fence_alloc", "+be_delay_min=3000", "+be_delay_max=6000"))
    errors = []
    log = open(os.path.join(build, f"fence_alloc.s{seed}.log")).read()
    if "FENCE_IN_ALLOC" not in log:
        errors.append("context 1 never waited for a slot, so the fence was not raised")
    if got["fences"] != 1:
        errors.append(f"{got['fences']} fences completed, expected 1")
    # A slow back end makes the slots differ from the model's, so context 0 is checked by its
    # output order and results only
    errors += [e for e in compare(jobs, expected, got, {0})
               if not e.startswith("ctx 0 record") and not e.startswith("ctx 0: PIC")]
    want = [(int(p["tag"]), int(p["poc"]), int(p["errmb"])) for p in expected["pics"] if int(p["ctx"]) == 0]
    have = [(int(p["tag"]), int(p["poc"]), int(p["errmb"])) for p in got["pics"] if int(p["ctx"]) == 0]
    if want != have:
        errors.append(f"ctx 0: PIC (tag, poc, errmb) {have}, expected {want}")
    return errors


def run_abort(build, sim, seed, timeout):
    """The back end abandons the second picture of context 1 after context 0 has decoded pictures,
    on its watchdog (timeout) or on an error response to its records, and the host fences context 1
    on the TIMEOUT result or a few cycles after the report. Only a watchdog abort may end a job
    TIMEOUT, no PIC entry of context 1 comes between the abort and the end of the fence, and context 0
    must decode and output as without it. The stand-in slice results follow the model's slices in
    order, so the fence must not drop a slice record that was already written."""
    jobs = two_ctx_jobs(build)
    expected = run_model(build, "two_ctx", jobs)
    name = "abort_timeout" if timeout else "abort_error"
    extra = ["+abort_ctx=1", "+abort_nth=1", f"+abort_fence_delay={1 if seed == 1 else 4}"]
    if timeout:
        extra.append("+abort_timeout")
    got = simulate(build, sim, name, seed, jobs, model_slice_mbs(expected, jobs), extra=extra)
    errors = []
    abort = got.get("abort")
    if abort is None:
        return ["no picture of context 1 was abandoned"]
    if got["fences"] != 1:
        errors.append(f"{got['fences']} fences completed, expected 1")
    errors += compare(jobs, expected, got, {0})

    # Results of context 1 jobs, matched by job number in issue order
    pending = list(jobs)
    timeouts = []
    for d in got["dones"]:
        match = next((j for j in pending if j[2] == int(d["job"])), None)
        if match is None:
            continue
        pending.remove(match)
        if match[1] == 1 and int(d["status"]) == STATUS["TIMEOUT"]:
            timeouts.append(int(d["job"]))
    want = [int(abort["job"])] if timeout else []
    if timeouts != want:
        errors.append(f"TIMEOUT results for jobs {timeouts}, expected {want}")

    # No PIC entry of context 1 from the abort to the end of the fence
    log = open(os.path.join(build, f"{name}.s{seed}.log")).read().split("\n")
    at = next(n for n, line in enumerate(log) if line.startswith("ABORT "))
    end = next((n for n, line in enumerate(log) if n > at and line.startswith("FENCE ctx=1")), len(log))
    late = [line for line in log[at:end] if line.startswith("PIC ctx=1 ")]
    if late:
        errors.append(f"{len(late)} PIC entries of context 1 between the abort and the fence, first {late[0]}")
    return errors


def damaged_jobs(build, sps_repeat):
    """main_b with a slice header cut short, a slice QP out of range and a NAL unit with
    forbidden_zero_bit set; optionally a damaged SPS repeat and a data partition NAL."""
    traced = nc.load_stream(nal_run.make_stream(build, "main_b"))
    sps0 = next(n for n in traced if n.type == 7)
    out = []
    vcl_seen = 0
    for n in traced:
        if n.type in nc.VCL_TYPES:
            vcl_seen += 1
            if vcl_seen == 4:
                out.append(n.raw[:3])
                continue
            if vcl_seen == 7:
                out.append(nal_run.rewrite_field(n, "slice_qp_delta", nc.se_code(40)))
                continue
            if sps_repeat and n.type == 5 and vcl_seen > 2 and n.get("first_mb_in_slice") == 0:
                out.append(sps0.raw)
        out.append(n.raw)
        if n.type in nc.VCL_TYPES and vcl_seen == 2:
            out.append(bytes([0x85, 0x88, 0x84]))
            if sps_repeat:
                out.append(nal_run.rewrite_field(sps0, "pic_width_in_mbs_minus1", nc.ue_code(5)))
                out.append(bytes([0x02, 0xFF, 0x00, 0x00, 0x03, 0x01]))
    return [nal_run.open_job(0, 0)] + nal_run.au_jobs(out, 0, 1, 300)


def repeated_slice_jobs(build):
    """baseline with the second slice of every third picture sent twice, so its first_mb_in_slice repeats."""
    out = []
    pictures = 0
    for n in nal_run.all_nals(nal_run.make_stream(build, "baseline")):
        out.append(n)
        if (n[0] & 31) in nc.VCL_TYPES:
            if nc.bits_of(n[1:2])[0] == "1":
                pictures += 1
            elif pictures % 3 == 2:
                out.append(n)
    return [nal_run.open_job(0, 0)] + nal_run.au_jobs(out, 0, 1, 500)


FIELD_STREAM = os.path.join(HERE, "..", "tests", "cases", "written_fields.264")


def unpaired_nals(drop=(7, 9)):
    """written_fields without the named fields: field 6 loses its partner before field 8 starts,
    and field 8 is still unpaired at the FLUSH."""
    groups = nc.au_groups(nal_run.all_nals(FIELD_STREAM))
    return [n for k, g in enumerate(groups) if k not in drop for n in g]


def unpaired_two_ctx_jobs(build):
    """The unpaired fields on context 1 interleaved job by job with baseline on context 0, so the
    picture registers hold a context 0 picture whenever a context 1 field is completed."""
    per_ctx = {0: nal_run.au_jobs(nal_run.all_nals(nal_run.make_stream(build, "baseline")), 0, 1, 100),
               1: nal_run.au_jobs(unpaired_nals(), 1, 8, 200)}
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(1, 7)]
    for k in range(max(len(j) for j in per_ctx.values())):
        for c in (0, 1):
            if k < len(per_ctx[c]):
                jobs.append(per_ctx[c][k])
    jobs += [(JOB_FLUSH, 0, 0, 0, b""), (JOB_FLUSH, 1, 0, 0, b"")]
    return numbered(jobs)


def rewrite_fields(nal, changes):
    """Replace several traced fields of a NAL unit, last field first, and re-apply emulation prevention."""
    text = nc.bits_of(nc.to_rbsp(nal.raw))
    for pos, name, bits, _ in sorted(nal.fields, key=lambda f: f[0], reverse=True):
        if name in changes:
            text = text[:pos] + changes[name] + text[pos + len(bits):]
    return nc.add_ep(nc.from_bits(text))


def field_mmco5_second_nals():
    """written_fields with MMCO 4 and MMCO 5 in the bottom field of frame 3, the second field of its
    pair, and the non-reference pair after it at frame_num 1. slice_qp_delta 1 makes the header grow by
    exactly 16 bits, so the I_PCM alignment of the slice data is kept."""
    fields = 0
    out = []
    for n in nc.load_stream(FIELD_STREAM):
        if n.type not in nc.VCL_TYPES:
            out.append(n.raw)
            continue
        if fields == 7:
            marking = "1" + nc.ue_code(4) + nc.ue_code(2) + nc.ue_code(5) + nc.ue_code(0)
            out.append(rewrite_fields(n, {"adaptive_ref_pic_marking_mode_flag": marking,
                                          "slice_qp_delta": nc.se_code(1)}))
        elif fields >= 8:
            width = next(len(bits) for _, name, bits, _ in n.fields if name == "frame_num")
            out.append(rewrite_fields(n, {"frame_num": format(1, f"0{width}b")}))
        else:
            out.append(n.raw)
        fields += 1
    return out


def field_mixed_marking_nals():
    """written_fields with MMCO 4 and MMCO 3 in the bottom field of frame 2, which make the top field
    of frame 1 long-term while its bottom field stays short-term, so the lists of field 6 hold frame 1
    in both parts. slice_qp_delta 4 makes the header grow by exactly 24 bits, which keeps the I_PCM
    alignment of the slice data."""
    fields = 0
    out = []
    for n in nc.load_stream(FIELD_STREAM):
        if n.type in nc.VCL_TYPES and fields == 5:
            # Field picture number 2 is the top field of frame 1 seen from a bottom field of frame 2
            marking = ("1" + nc.ue_code(4) + nc.ue_code(1) + nc.ue_code(3) + nc.ue_code(2) + nc.ue_code(0) +
                       nc.ue_code(0))
            out.append(rewrite_fields(n, {"adaptive_ref_pic_marking_mode_flag": marking,
                                          "slice_qp_delta": nc.se_code(4)}))
        else:
            out.append(n.raw)
        fields += n.type in nc.VCL_TYPES
    return out


def rewrite_aligned(nal, changes):
    """rewrite_fields with slice_qp_delta moved as little as possible so that the header grows by whole
    bytes, which keeps the I_PCM alignment of the slice data."""
    old = {name: bits for _, name, bits, _ in nal.fields}
    growth = sum(len(bits) - len(old[name]) for name, bits in changes.items())
    qp = nal.get("slice_qp_delta")
    for step in (0, 1, -1, 2, -2, 3, -3, 4, -4):
        code = nc.se_code(qp + step)
        if (growth + len(code) - len(old["slice_qp_delta"])) % 8 == 0:
            return rewrite_fields(nal, dict(changes, slice_qp_delta=code))
    raise ValueError("no slice_qp_delta keeps the header aligned")


def marking_code(*elements):
    """adaptive_ref_pic_marking_mode_flag set, then the MMCO elements and the ending 0."""
    return "1" + "".join(nc.ue_code(v) for v in elements) + nc.ue_code(0)


def rewrite_pictures(nals, changes, aligned=True):
    """Apply the changes to every slice of the pictures named by their index in decoding order (each
    field counts as a picture), keeping the header aligned unless the stream has no I_PCM."""
    out = []
    picture = -1
    for n in nals:
        if n.type not in nc.VCL_TYPES:
            out.append(n.raw)
            continue
        if n.get("first_mb_in_slice") == 0:
            picture += 1
        if picture not in changes:
            out.append(n.raw)
        else:
            out.append(rewrite_aligned(n, changes[picture]) if aligned else rewrite_fields(n, changes[picture]))
    return out


def mmco2_missing_nals(build):
    """baseline (CAVLC without I_PCM) with frame 2 made long-term index 0 by MMCO 4 and 6, then MMCO 2 in frame 4 on long-term
    picture number 1, which no picture holds, and MMCO 2 in frame 5 on number 0, which frame 2 holds."""
    flag = "adaptive_ref_pic_marking_mode_flag"
    return rewrite_pictures(nc.load_stream(nal_run.make_stream(build, "baseline")), {
        2: {flag: marking_code(4, 2, 6, 0)},
        4: {flag: marking_code(2, 1)},
        5: {flag: marking_code(2, 0)}}, aligned=False)


def field_index_nals(mmco6):
    """written_fields with MMCO 4 (MaxLongTermFrameIdx 0) in the bottom field of frame 2, followed by
    MMCO 3 with long-term index 1, which is beyond it, or by a legal MMCO 3 on the top field of frame 1
    and MMCO 6 with index 1."""
    flag = "adaptive_ref_pic_marking_mode_flag"
    marking = marking_code(4, 1, 3, 2, 0, 6, 1) if mmco6 else marking_code(4, 1, 3, 2, 1)
    return rewrite_pictures(nc.load_stream(FIELD_STREAM), {5: {flag: marking}})


def field_conceal_nals():
    """written_paff_mixed with first_mb_in_slice 7 in the top first field of frame 2, its bottom second
    field and the bottom first field of frame 4, so each field starts with a conceal run."""
    path = os.path.join(HERE, "..", "tests", "cases", "written_paff_mixed.264")
    first = {"first_mb_in_slice": nc.ue_code(7)}
    return rewrite_pictures(nc.load_stream(path), {3: first, 4: first, 6: first})


def gap_bump_nals(frame_num):
    """written_paff_mixed without the top field of frame 4, so its bottom field (POC 17) is completed as
    an unpaired field and waits for output, and with the non-reference frame after it moved to the
    given frame_num and POC 14. The gap frames fill the DPB, so bumping outputs the unpaired field
    ahead of the frame, which a frame added without the gap would have output at once."""
    path = os.path.join(HERE, "..", "tests", "cases", "written_paff_mixed.264")
    last = {"frame_num": format(frame_num, "04b"), "pic_order_cnt_lsb": format(14, "08b")}
    nals = nc.load_stream(path)
    rewritten = rewrite_pictures(nals, {8: last}, aligned=False)
    groups = nc.au_groups(rewritten)
    return [n for k, g in enumerate(groups) if k != 7 for n in g]
def damaged_poc_split_nals(build):
    """high_cqm with pic_order_cnt_lsb 10 in the second slice of the first non-reference picture (POC 2),
    so that this slice starts a picture of its own in the same access unit, and with the third slice cut
    inside its header, so that a bad slice is the last slice event of the job. Stream 956 of the damage
    run has this sequence."""
    out = []
    slices = 0
    for n in nc.load_stream(nal_run.make_stream(build, "high_cqm")):
        if n.type not in nc.VCL_TYPES or n.raw[0] >> 5 != 0 or slices >= 3:
            out.append(n.raw)
            continue
        slices += 1
        if slices == 2:
            width = next(len(bits) for _, name, bits, _ in n.fields if name == "pic_order_cnt_lsb")
            out.append(rewrite_fields(n, {"pic_order_cnt_lsb": format(10, f"0{width}b")}))
        elif slices == 3:
            out.append(n.raw[:3])
        else:
            out.append(n.raw)
    return out


# Cases whose slices the reference model finds bad in their data
DATA_ERROR_CASES = ("field_conceal",)

# Cases that run a stream of tests/cases under other testbench settings
CASE_STREAM = {"fields_desc_slow": "written_fields"}
# The first field's descriptor response comes after the second field's descriptor write, and the
# second field's response comes long after, so that the pair is output in between
CASE_EXTRA = {"fields_desc_slow": ("+desc_rsp_delay=2000", "+desc_pair_delay=30000")}

# Slots given at OPEN where a case needs other than 16
CASE_SLOTS = {"few_slots": 4, "written_gap_one_ref": 3, "written_gap_nonref": 3}


def case_jobs(build, name):
    if name == "repeated_slice":
        jobs = repeated_slice_jobs(build)
        jobs.append((JOB_FLUSH, 0, 0, 0, b""))
        return numbered(jobs), {0}
    if name == "few_slots":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(nal_run.all_nals(nal_run.make_stream(build, "baseline")),
                                                          0, 1, 600)
        jobs.append((JOB_FLUSH, 0, 0, 0, b""))
        return numbered(jobs), {0}
    if name == "two_ctx":
        return two_ctx_jobs(build), {0, 1}
    if name == "unsupported":
        hi = nal_run.make_stream(build, "high10")
        base = nal_run.make_stream(build, "baseline")
        ja = nal_run.au_jobs(nal_run.all_nals(base), 0, 1, 100)
        jb = nal_run.au_jobs(nal_run.all_nals(hi), 2, 1, 300)
        jobs = [nal_run.open_job(0, 0), nal_run.open_job(2, 0)] + ja[:2] + jb + ja[2:]
        jobs += [(JOB_FLUSH, 0, 0, 0, b""), (JOB_FLUSH, 2, 0, 0, b"")]
        return numbered(jobs), {0, 2}
    if name == "unpaired_two_ctx":
        return unpaired_two_ctx_jobs(build), {0, 1}
    if name in ("damaged", "damaged_sps"):
        jobs = damaged_jobs(build, name == "damaged_sps")
    elif name == "unpaired_fields":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(unpaired_nals(), 0, 1, 100)
    elif name == "field_mixed_marking":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(field_mixed_marking_nals(), 0, 1, 100)
    elif name == "mmco2_missing":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(mmco2_missing_nals(build), 0, 1, 100)
    elif name in ("field_mmco3_index", "field_mmco6_index"):
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(field_index_nals(name == "field_mmco6_index"), 0, 1, 100)
    elif name in ("gap_bump_unpaired", "gap_bump_long"):
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(gap_bump_nals(9 if name == "gap_bump_unpaired" else 1),
                                                          0, 1, 100)
    elif name == "field_conceal":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(field_conceal_nals(), 0, 1, 100)
    elif name == "field_mmco5_second":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(field_mmco5_second_nals(), 0, 1, 100)
    elif name == "damaged_poc_split":
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(damaged_poc_split_nals(build), 0, 1, 100)
    else:
        path = os.path.join(HERE, "..", "tests", "cases", CASE_STREAM.get(name, name) + ".264")
        if not os.path.exists(path):
            path = nal_run.make_stream(build, name)
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(nal_run.all_nals(path), 0, 1, 100)
    jobs.append((JOB_FLUSH, 0, 0, 0, b""))
    return numbered(jobs), {0}


def run_repeat_counts(build, sim, seed):
    """The repeated slices against the stream itself: each is dropped, counted bad and never sent as data,
    and every picture is still output once. The macroblock counts come from the stream's slice sizes."""
    jobs, _ = case_jobs(build, "repeated_slice")
    expected = run_model(build, "baseline", numbered([nal_run.open_job(0, 0)] + nal_run.au_jobs(
        nal_run.all_nals(nal_run.make_stream(build, "baseline")), 0, 1, 100) + [(JOB_FLUSH, 0, 0, 0, b"")]))
    got = simulate(build, sim, "repeated_counts", seed, jobs, model_slice_mbs(expected, jobs))
    errors = []
    if got["timeout"]:
        errors.append("testbench timed out")
    if got["orphans"]:
        errors.append(f"{got['orphans']} slice data runs without a slice record")
    repeats = {}
    for kind, _, job, _, data in jobs:
        if kind == JOB_DECODE:
            seen = set()
            count = 0
            for n in nc.split_annexb(data):
                if n and (n[0] & 31) in nc.VCL_TYPES:
                    count += n in seen
                    seen.add(n)
            repeats[job] = count
    for d in got["dones"]:
        job = int(d["job"])
        if job in repeats:
            want = (STATUS["CONCEALED"] if repeats[job] else STATUS["OK"], repeats[job])
            have = (int(d["status"]), int(d["bad"]))
            if have != want:
                errors.append(f"job {job}: DONE status/bad {have}, expected {want}")
    pictures = sum(1 for kind, *_ in jobs if kind == JOB_DECODE)
    if len(got["pics"]) != pictures:
        errors.append(f"{len(got['pics'])} PIC entries, expected {pictures}")
    return errors


def run_case(build, sim, name, seed):
    if name == "fence":
        return run_fence(build, sim, seed)
    if name == "fence_alloc":
        return run_fence_alloc(build, sim, seed)
    if name in ("abort_error", "abort_timeout"):
        return run_abort(build, sim, seed, name == "abort_timeout")
    if name == "repeated_counts":
        return run_repeat_counts(build, sim, seed)
    jobs, contexts = case_jobs(build, name)
    slots = CASE_SLOTS.get(name, 16)
    expected = run_model(build, name, jobs, slots)
    got = simulate(build, sim, name, seed, jobs, model_slice_mbs(expected, jobs, bad_from_end=name in DATA_ERROR_CASES),
                   slots=slots, extra=CASE_EXTRA.get(name, ()))
    errors = compare(jobs, expected, got, contexts)
    if name == "few_slots" and not all(int(d["status"]) == STATUS["UNSUPPORTED"] for d in got["dones"]
                                       if int(d["slices"]) > 0):
        errors.append("a job with slices did not end UNSUPPORTED")
    if name == "repeated_slice" and not any(int(d["bad"]) > 0 for d in got["dones"]):
        errors.append("no repeated slice was counted bad")
    if name == "unsupported" and not any(int(d["status"]) == STATUS["UNSUPPORTED"] for d in got["dones"]):
        errors.append("no UNSUPPORTED result")
    if name.startswith("damaged") and not any(int(d["status"]) == STATUS["CONCEALED"] for d in got["dones"]):
        errors.append("no CONCEALED result")
    return errors


CASES = ("baseline", "poc1", "main_b", "high_cqm", "damaged", "damaged_sps", "two_ctx", "fence", "fence_alloc",
         "abort_error", "abort_timeout",
         "unsupported",
         "repeated_slice", "repeated_counts", "few_slots", "no_vui",
         "qcif_main_refs_b", "qcif_main_wp_pyramid", "qcif_high_cabac_b_wp", "written_b_lists",
         "written_marking", "written_gap_poc1", "written_gap_mmco5", "written_bad_refs", "written_gap_one_ref",
         "written_gap_mmco12", "written_gap_nonref",
         "written_fields", "written_b_fields", "written_field_marking", "written_field_mmco5", "written_paff_mixed",
         "unpaired_fields", "unpaired_two_ctx", "field_mmco5_second", "field_mixed_marking", "mmco2_missing",
         "field_mmco3_index", "field_mmco6_index", "field_conceal", "fields_desc_slow", "gap_bump_unpaired",
         "gap_bump_long")
CASES += ("damaged_poc_split",)


# ---- Picture manager results at a context fence ----------------------------------------------------------------
# This block adds the fence_result and fence_end cases. It keeps to itself so that it merges apart from the other cases.

FENCE_RESULT_DELAY = 20000


def fence_result_jobs(build):
    """Four pictures of context 0 and six of context 1 in turn, then a FLUSH of context 1 and one of context 0,
    with job numbers that are not reused, because the slow back end reports pictures long after their jobs
    have ended."""
    streams = {0: nal_run.make_stream(build, "baseline"), 1: nal_run.make_stream(build, "main_b")}
    per_ctx = {0: nal_run.au_jobs(nal_run.all_nals(streams[0]), 0, 1, 100)[:4],
               1: nal_run.au_jobs(nal_run.all_nals(streams[1]), 1, 8, 200)[:6]}
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(1, 7)]
    for k in range(6):
        for c in (0, 1):
            if k < len(per_ctx[c]):
                jobs.append(per_ctx[c][k])
    jobs += [(JOB_FLUSH, 1, 0, 0, b""), (JOB_FLUSH, 0, 0, 0, b"")]
    return [(kind, ctx, k, k + 1, data) for k, (kind, ctx, _, _, data) in enumerate(jobs)]


def run_fence_result(build, sim, seed):
    """Context 1 is reset once its FLUSH has ended while the FLUSH's PIC entries still wait for a slow back
    end. The fence drops those entries, and the FLUSH then has nothing left to wait for, in the cycle in
    which dpb_done rises. No result of a context 1 job may come after the fence, and context 0 must decode
    and output as without it."""
    jobs = fence_result_jobs(build)
    expected = run_model(build, "fence_result", jobs)
    delay = f"{FENCE_RESULT_DELAY}"
    got = simulate(build, sim, "fence_result", seed, jobs, model_slice_mbs(expected, jobs),
                   fence_at=5 * FENCE_RESULT_DELAY, fence_ctx=1,
                   extra=(f"+be_delay_min={delay}", f"+be_delay_max={delay}"))
    errors = []
    if got["fences"] != 1:
        errors.append(f"{got['fences']} fences completed, expected 1")
    errors += compare(jobs, expected, got, {0})

    # The fence must come after the last record of context 1 and drop some of its PIC entries
    log = open(os.path.join(build, f"fence_result.s{seed}.log")).read().splitlines()
    at = next((n for n, line in enumerate(log) if line.startswith("FENCE ctx=1")), len(log))
    if any(line.startswith("RECW ctx=1") for line in log[at:]):
        errors.append("records of context 1 after its fence, so the fence came too early")
    want = sum(1 for p in expected["pics"] if int(p["ctx"]) == 1)
    have = sum(1 for p in got["pics"] if int(p["ctx"]) == 1)
    if have >= want:
        errors.append(f"{have} of {want} PIC entries of context 1 written, so the fence dropped none")

    # No result of a context 1 job after the fence
    ctx1_jobs = {j[2] for j in jobs if j[1] == 1}
    for line in log[at:]:
        if line.startswith("DONE ") and int(line.split("job=")[1].split()[0]) in ctx1_jobs:
            errors.append(f"result of a context 1 job after the fence: {line}")
    return errors


def run_fence_end(build, sim, seed):
    """Context 1 is reset while the manager ends one of its pictures, before the picture's descriptor
    write. The write is dropped with the picture (assertion a_fence_no_new_desc), and context 0 must
    decode and output as without the reset."""
    jobs = two_ctx_jobs(build)
    expected = run_model(build, "two_ctx", jobs)
    got = simulate(build, sim, "fence_end", seed, jobs, model_slice_mbs(expected, jobs), fence_ctx=1,
                   extra=("+fence_end",))
    errors = []
    log = open(os.path.join(build, f"fence_end.s{seed}.log")).read()
    if "FENCE_IN_END" not in log:
        errors.append("context 1 never ended a picture, so the fence was not raised")
    if got["fences"] != 1:
        errors.append(f"{got['fences']} fences completed, expected 1")
    errors += compare(jobs, expected, got, {0})
    return errors


CASES += ("fence_result", "fence_end")
run_case_without_fence_block = run_case


def run_case(build, sim, name, seed):  # noqa: F811
    if name == "fence_result":
        return run_fence_result(build, sim, seed)
    if name == "fence_end":
        return run_fence_end(build, sim, seed)
    return run_case_without_fence_block(build, sim, name, seed)

# ---- End of the picture manager fence block -----------------------------------------------------------------------


# ---- Front end fence windows ------------------------------------------------------------------------------------
# This block adds the fence_* cases of ntv_nal. It keeps to itself so that it merges apart from the other cases.

# A fence at a point where ntv_nal still holds work of the context. The case
# passes when the fence completes once, no event, read, write, record or slice data of a job it
# ended comes after it, and context 0 decodes as without it.
SPS_RECORDS = (0, 0x10000)
PPS_RECORDS = (0x10000, 0x30000)
FILLER_BYTES = 6000
SHORT_SLICE_BYTES = 48


def sei_first_jobs(build):
    """two_ctx with the SEI of context 1's first access unit moved between its SPS and PPS."""
    jobs = two_ctx_jobs(build)
    out = []
    moved = False
    for kind, ctx, job, tag, data in jobs:
        if kind == JOB_DECODE and ctx == 1 and not moved:
            nals = [n for n in nc.split_annexb(data) if n]
            types = [n[0] & 31 for n in nals]
            if 6 in types and 7 in types:
                sei = nals.pop(types.index(6))
                nals.insert(types.index(7) + 1, sei)
                data = nc.annexb(nals)
                moved = True
        out.append((kind, ctx, job, tag, data))
    return out


def short_slice_jobs(build, filler_ctx=None):
    """Context 0 baseline with its PPS in every job, and context 1 main_b with every job after the
    first cut to its slices' first bytes, two context 0 jobs between context 1 jobs. The PPS repeats
    move context 1's parameter sets out of the on-chip copies, so its slices load them, and the short
    jobs leave the stream idle while their slice headers are parsed. With filler_ctx, a job of that
    context with one long filler NAL unit goes before the last context 1 job, which is followed only by
    the FLUSH commands."""
    base = nal_run.au_jobs(nal_run.all_nals(nal_run.make_stream(build, "baseline")), 0, 1, 100)
    pps = next(n for n in nal_run.all_nals(nal_run.make_stream(build, "baseline")) if n[0] & 31 == 8)
    ctx0 = []
    for k, (kind, ctx, job, tag, data) in enumerate(base):
        nals = [n for n in nc.split_annexb(data) if n]
        if k > 0:
            nals = [pps] + nals
        ctx0.append((kind, ctx, job, tag, nc.annexb(nals)))
    ctx1 = []
    for k, (kind, ctx, job, tag, data) in enumerate(
            nal_run.au_jobs(nal_run.all_nals(nal_run.make_stream(build, "main_b")), 1, 8, 200)):
        if k > 0:
            nals = [n[:SHORT_SLICE_BYTES] for n in nc.split_annexb(data) if n and (n[0] & 31) in nc.VCL_TYPES]
            data = nc.annexb(nals)
        ctx1.append((kind, ctx, job, tag, data))
    filler = bytes([0x0C]) + b"\xff" * FILLER_BYTES + b"\x80"
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(1, 7)]
    if filler_ctx is not None:
        jobs.append(nal_run.open_job(filler_ctx, 0))
    jobs.append(ctx1[0])
    for k in range(1, len(ctx1)):
        jobs += ctx0[2 * k - 2:2 * k]
        if filler_ctx is not None and k == len(ctx1) - 1:
            jobs += ctx0[2 * k:]
            jobs.append((JOB_DECODE, filler_ctx, 0, 400 + k, nc.annexb([filler])))
        jobs.append(ctx1[k])
    if filler_ctx is None:
        jobs += ctx0[2 * len(ctx1) - 2:]
    jobs += [(JOB_FLUSH, 0, 0, 0, b""), (JOB_FLUSH, 1, 0, 0, b"")]
    return numbered(jobs)


# Stimulus and testbench settings of each fence window case
FENCE_CASES = {
    "fence_slice_header": ("short", ["+fence_on=slice_header", "+rd_latency=300"]),
    "fence_slice_event": ("short", ["+fence_on=slice_event"]),
    "fence_slice_data": ("short", ["+fence_on=slice_data"]),
    "fence_sps_write": ("sei_first", ["+err_ctx=1", f"+err_low={SPS_RECORDS[0]}", f"+err_high={SPS_RECORDS[1]}",
                                      "+wr_gap=300", "+wr_latency=20"]),
    "fence_pps_write": ("two_ctx", ["+err_ctx=1", f"+err_low={PPS_RECORDS[0]}", f"+err_high={PPS_RECORDS[1]}",
                                    "+wr_gap=300", "+wr_latency=20"]),
    "fence_ahead_wait": ("filler", ["+fence_on=ahead_wait", "+rd_latency=300"]),
    "fence_load_wait": ("short", ["+fence_on=load_wait", "+wr_gap=300"]),
}


def run_fence_window(build, sim, name, seed):
    stimulus, extra = FENCE_CASES[name]
    if stimulus == "short":
        jobs = short_slice_jobs(build)
    elif stimulus == "filler":
        jobs = short_slice_jobs(build, filler_ctx=2)
    elif stimulus == "sei_first":
        jobs = sei_first_jobs(build)
    else:
        jobs = two_ctx_jobs(build)
    expected = run_model(build, f"{name}_model", jobs)
    got = simulate(build, sim, name, seed, jobs, model_slice_mbs_by_ctx(expected, jobs), fence_ctx=1, extra=extra)
    log = open(os.path.join(build, f"{name}.s{seed}.log")).read().split("\n")
    errors = []
    if not any(line.startswith(("FENCE_AT ", "WRITE_ERROR ")) for line in log):
        errors.append("the fence point was never reached")
    # An error case fences again for every later job that writes into the failing records
    if got["fences"] < 1 or ("+err_ctx=1" not in extra and got["fences"] != 1):
        errors.append(f"{got['fences']} fences completed, expected {'at least ' if '+err_ctx=1' in extra else ''}1")
    late = [line for line in log if line.startswith("LATE ")]
    if late:
        errors.append(f"{len(late)} cycles of work of a fenced job after its fence, first: {late[0]}")
    errors += compare(jobs, expected, got, {0})
    return errors



def model_slice_mbs_by_ctx(expected, jobs):
    """model_slice_mbs as (context, count) pairs, so that each slice result takes the next count of
    its own context whatever slices of other contexts a fence drops."""
    out = []
    for kind, ctx, _, _, data in jobs:
        if kind == JOB_DECODE:
            out += [ctx] * sum(1 for n in nc.split_annexb(data) if n and (n[0] & 31) in nc.VCL_TYPES)
    return list(zip(out, model_slice_mbs(expected, jobs)))


CASES += tuple(FENCE_CASES)
run_case_without_nal_fence_block = run_case


def run_case(build, sim, name, seed):  # noqa: F811
    if name in FENCE_CASES:
        return run_fence_window(build, sim, name, seed)
    return run_case_without_nal_fence_block(build, sim, name, seed)

# ---- End of the front end fence block ----------------------------------------------------------------------------


def main():
    build = sys.argv[1]
    only = sys.argv[2:]
    sim = os.path.join(build, "obj", "tb_dpb")
    passed = failed = known = 0
    xfail = set()
    xfail_path = os.path.join(HERE, "..", "xfail.txt")
    if os.path.exists(xfail_path):
        for line in open(xfail_path):
            if line.strip() and not line.startswith("#"):
                xfail.add(line.split()[0])
    for name in CASES:
        if only and name not in only:
            continue
        for seed in (1, 2):
            case_id = f"dpb.{name}.s{seed}"
            try:
                errors = run_case(build, sim, name, seed)
            except Exception as exc:  # a case that cannot run fails
                errors = [f"case could not run: {exc}"]
            for e in errors[:10]:
                print(f"  {e}")
            if errors and case_id in xfail:
                print(f"{case_id}: failed, a known issue in dv/xfail.txt")
                known += 1
            elif errors:
                print(f"{case_id}: FAILED")
                failed += 1
            else:
                print(f"{case_id}: passed")
                passed += 1
            sys.stdout.flush()
    if known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
