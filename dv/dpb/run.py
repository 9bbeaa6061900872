#!/usr/bin/env python3
"""Run the ntv_dpb cases: x264 streams through ntv_nal into ntv_dpb.

Expected POCs, marking, lists and output order come from a short frame-only
model of H.264 8.2.1, 8.2.4 and 8.2.5 written here from the specification,
with the slice header fields taken from ffmpeg's trace_headers.
"""
import os
import subprocess
import sys

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "nal"))
import nal_check as nc  # noqa: E402
import run as nal_run  # noqa: E402

JOB_FLUSH = 2


def model(traced):
    """Per picture: POC and list POCs of each slice; output in POC order within each IDR period."""
    sps_by_id, pps_by_id = {}, {}
    refs = []  # dicts: frame_num, poc
    prev = {"msb": 0, "lsb": 0, "fn": 0, "offset": 0, "ref_fn": 0}
    pictures = []
    outputs = []
    waiting = []
    pic = None

    def wrap_of(r, p, maxfn):
        return r["fn"] - maxfn if r["fn"] > p["fn"] else r["fn"]

    def finish(p):
        if p is None:
            return
        maxfn = 1 << (p["sps"].get("log2_max_frame_num_minus4") + 4)
        mmco5 = False
        if p["ref"]:
            current_long = None
            if p["idr"]:
                refs.clear()
                if p["long_term_ref"]:
                    current_long = 0
            elif p.get("mmcos", "-") != "-":
                for item in p["mmcos"].strip(",").split(","):
                    op, diff, ltnum, ltidx, maxplus = (int(x) for x in item.split(":"))
                    target = p["fn"] - (diff + 1)
                    if op == 1:
                        refs[:] = [r for r in refs if r["long"] or wrap_of(r, p, maxfn) != target]
                    elif op == 2:
                        refs[:] = [r for r in refs if not (r["long"] and r["idx"] == ltnum)]
                    elif op == 3:
                        refs[:] = [r for r in refs if not (r["long"] and r["idx"] == ltidx)]
                        for r in refs:
                            if not r["long"] and wrap_of(r, p, maxfn) == target:
                                r["long"], r["idx"] = True, ltidx
                    elif op == 4:
                        refs[:] = [r for r in refs if not (r["long"] and r["idx"] >= maxplus)]
                    elif op == 5:
                        refs.clear()
                        mmco5 = True
                    elif op == 6:
                        refs[:] = [r for r in refs if not (r["long"] and r["idx"] == ltidx)]
                        current_long = ltidx
            else:
                limit = max(p["sps"].get("max_num_ref_frames"), 1)
                if len(refs) >= limit:
                    shorts = [r for r in refs if not r["long"]]
                    if shorts:
                        refs.remove(min(shorts, key=lambda r: wrap_of(r, p, maxfn)))
            if mmco5:
                # The picture's POC restarts from zero and earlier pictures are output first
                waiting.remove(p["poc"])
                outputs.extend(sorted(waiting))
                waiting.clear()
                p["poc"] = 0
                waiting.append(p["poc"])
            refs.append({"fn": 0 if mmco5 else p["fn"], "poc": p["poc"], "long": current_long is not None,
                         "idx": current_long if current_long is not None else 0})
            prev["msb"], prev["lsb"] = (0, 0) if mmco5 else (p["msb"], p["lsb"])
            prev["ref_fn"] = 0 if mmco5 else p["fn"]
        prev["fn"], prev["offset"] = (0, 0) if mmco5 else (p["fn"], p["offset"])

    for nal in traced:
        if nal.type == 7:
            sps_by_id[nal.get("seq_parameter_set_id")] = nal
            continue
        if nal.type == 8:
            pps_by_id[nal.get("pic_parameter_set_id")] = nal
            continue
        pps = pps_by_id[nal.get("pic_parameter_set_id")]
        sps = sps_by_id[pps.get("seq_parameter_set_id")]
        g = nal.get
        key = (g("frame_num"), g("pic_order_cnt_lsb"), nal.type, g("nal_ref_idc") != 0, g("idr_pic_id"))
        if pic is None or g("first_mb_in_slice") == 0 or key != pic["key"]:
            finish(pic)
            idr = nal.type == 5
            fn = g("frame_num")
            maxfn = 1 << (sps.get("log2_max_frame_num_minus4") + 4)
            msb = lsb = offset = 0
            if sps.get("pic_order_cnt_type") == 0:
                maxlsb = 1 << (sps.get("log2_max_pic_order_cnt_lsb_minus4") + 4)
                pmsb, plsb = (0, 0) if idr else (prev["msb"], prev["lsb"])
                lsb = g("pic_order_cnt_lsb")
                if lsb < plsb and plsb - lsb >= maxlsb // 2:
                    msb = pmsb + maxlsb
                elif lsb > plsb and lsb - plsb > maxlsb // 2:
                    msb = pmsb - maxlsb
                else:
                    msb = pmsb
                top = msb + lsb
                poc = min(top, top + g("delta_pic_order_cnt_bottom"))
            elif sps.get("pic_order_cnt_type") == 1:
                offset = 0 if idr else (prev["offset"] + maxfn if prev["fn"] > fn else prev["offset"])
                cycle = sps.get("num_ref_frames_in_pic_order_cnt_cycle")
                offsets = sps.lists.get("offset_for_ref_frame", [])
                offsets = [sps.get(f"offset_for_ref_frame[{i}]") for i in range(cycle)]
                absolute = offset + fn if cycle else 0
                if g("nal_ref_idc") == 0 and absolute > 0:
                    absolute -= 1
                expected = 0
                if absolute > 0:
                    count, inside = divmod(absolute - 1, cycle)
                    expected = count * sum(offsets) + sum(offsets[:inside + 1])
                if g("nal_ref_idc") == 0:
                    expected += sps.get("offset_for_non_ref_pic")
                top = expected + g("delta_pic_order_cnt[0]")
                bottom = top + sps.get("offset_for_top_to_bottom_field") + g("delta_pic_order_cnt[1]")
                poc = min(top, bottom)
            else:
                offset = 0 if idr else (prev["offset"] + maxfn if prev["fn"] > fn else prev["offset"])
                poc = 0 if idr else 2 * (offset + fn) - (0 if g("nal_ref_idc") else 1)
            if idr:
                refs.clear()
                outputs.extend(sorted(waiting))
                waiting.clear()
            elif fn != prev["ref_fn"] and fn != (prev["ref_fn"] + 1) % maxfn:
                # Gap in frame_num (8.2.5.2): non-existing frames, with the sliding window
                gap = (prev["ref_fn"] + 1) % maxfn
                limit = max(sps.get("max_num_ref_frames"), 1)
                if (fn - gap) % maxfn > sps.get("max_num_ref_frames"):
                    gap = (fn - sps.get("max_num_ref_frames")) % maxfn
                while gap != fn:
                    real = [r for r in refs if not r.get("nonexist")]
                    recent = real[-1] if real else None
                    gap_pic = {"fn": gap}
                    shorts = [r for r in refs if not r["long"]]
                    if len(refs) >= limit and shorts:
                        refs.remove(min(shorts, key=lambda r: wrap_of(r, gap_pic, maxfn)))
                    if recent is not None:
                        refs.append({"fn": gap, "poc": recent["poc"], "long": False, "idx": 0, "nonexist": True})
                    gap = (gap + 1) % maxfn
            pic = {"key": key, "poc": poc, "poc_decoded": poc, "fn": fn, "idr": idr, "ref": g("nal_ref_idc") != 0, "msb": msb, "lsb": lsb,
                   "offset": offset, "sps": sps, "slices": [],
                   "long_term_ref": g("long_term_reference_flag")}
            waiting.append(poc)
            pictures.append(pic)
        # Lists of this slice
        st = g("slice_type") % 5
        maxfn = 1 << (sps.get("log2_max_frame_num_minus4") + 4)
        exp, _ = nc.slice_expect(nal, sps, pps)
        if len(pic["slices"]) == 0:
            pic["mmcos"] = exp["mmcos"]
        lists = [[], []]
        shorts = [r for r in refs if not r["long"]]
        longs = sorted([r for r in refs if r["long"]], key=lambda r: r["idx"])
        if st == 0:
            lists[0] = sorted(shorts, key=lambda r: -wrap_of(r, pic, maxfn)) + longs
        elif st == 1:
            before = sorted([r for r in shorts if r["poc"] < pic["poc"]], key=lambda r: -r["poc"])
            after = sorted([r for r in shorts if r["poc"] > pic["poc"]], key=lambda r: r["poc"])
            lists[0] = before + after + longs
            lists[1] = after + before + longs
            if len(lists[1]) > 1 and lists[1] == lists[0]:
                lists[1][0], lists[1][1] = lists[1][1], lists[1][0]
        final = []
        for lst in (0, 1):
            mods = exp[f"mods_l{lst}"]
            count = exp[f"num_ref_l{lst}"]
            cur = lists[lst][:count] + [None] * max(0, count - len(lists[lst]))
            if mods != "-":
                pred = pic["fn"]
                idx = 0
                for item in mods.strip(",").split(","):
                    idc, val = (int(x) for x in item.split(":"))
                    if idc == 2:
                        target = next(r for r in refs if r["long"] and r["idx"] == val)
                    else:
                        pred = (pred - (val + 1)) % maxfn if idc == 0 else (pred + val + 1) % maxfn
                        pnum = pred - maxfn if pred > pic["fn"] else pred
                        target = next(r for r in shorts if wrap_of(r, pic, maxfn) == pnum)
                    cur = cur[:idx] + [target] + cur[idx:]
                    idx += 1
                    rest = [r for r in cur[idx:] if r is not target]
                    cur = (cur[:idx] + rest)[:count]
            final.append([r["poc"] if r and not r.get("nonexist") else None for r in cur[:count]])
        pic["slices"].append(final)
    finish(pic)
    outputs.extend(sorted(waiting))
    return pictures, outputs


def slice_mbs(traced):
    """Macroblocks of each slice, from the next slice's first_mb_in_slice."""
    vcl = []
    sps_by_id, pps_by_id = {}, {}
    for nal in traced:
        if nal.type == 7:
            sps_by_id[nal.get("seq_parameter_set_id")] = nal
        elif nal.type == 8:
            pps_by_id[nal.get("pic_parameter_set_id")] = nal
        else:
            sps = sps_by_id[pps_by_id[nal.get("pic_parameter_set_id")].get("seq_parameter_set_id")]
            seq = nc.seq_expect(sps)
            vcl.append((nal.get("first_mb_in_slice"), seq["width"] * seq["height"]))
    counts = []
    for k, (first, total) in enumerate(vcl):
        nxt = vcl[k + 1][0] if k + 1 < len(vcl) and vcl[k + 1][0] != 0 else total
        counts.append(nxt - first)
    return counts


def parse(log):
    out = {"pics": [], "slices": [], "refs": [], "pic_entries": [], "dones": [], "conceal": [],
           "timeout": False}
    for line in open(log):
        parts = line.split()
        if not parts:
            continue
        kv = dict(p.split("=", 1) for p in parts[1:] if "=" in p)
        if parts[0] == "PICREC":
            out["pics"].append(kv)
        elif parts[0] == "SLICEREC":
            out["slices"].append({"rec": kv, "refs": [[], []]})
        elif parts[0] == "REF":
            out["slices"][-1]["refs"][int(kv["list"])].append(int(kv["poc"]))
        elif parts[0] == "PIC":
            out["pic_entries"].append(kv)
        elif parts[0] == "DONE":
            out["dones"].append(kv)
        elif parts[0] == "CONCEAL":
            out["conceal"].append((int(kv["first"]), int(kv["count"])))
        elif parts[0] == "TIMEOUT":
            out["timeout"] = True
    return out


def run_two_ctx(build, sim, seed, fence_at=0):
    """baseline on context 0 and main_b on context 1, jobs interleaved; optionally context 1
    is reset in mid-stream and context 0 must not notice."""
    streams = {0: nal_run.make_stream(build, "baseline"), 1: nal_run.make_stream(build, "main_b")}
    traced = {c: nc.load_stream(p) for c, p in streams.items()}
    per_ctx_jobs = {0: nal_run.au_jobs(nal_run.all_nals(streams[0]), 0, 1, 100),
                    1: nal_run.au_jobs(nal_run.all_nals(streams[1]), 1, 8, 200)}
    counts = {c: slice_mbs(traced[c]) for c in streams}
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(1, 7)]
    mb_list = []
    for k in range(max(len(j) for j in per_ctx_jobs.values())):
        for c in (0, 1):
            if k < len(per_ctx_jobs[c]):
                job = per_ctx_jobs[c][k]
                jobs.append(job)
                vcl = sum(1 for n in nc.split_annexb(job[4]) if n and (n[0] & 31) in nc.VCL_TYPES)
                mb_list += counts[c][:vcl]
                counts[c] = counts[c][vcl:]
    jobs.append((JOB_FLUSH, 0, 0, 998, b""))
    jobs.append((JOB_FLUSH, 1, 0, 999, b""))
    # Job numbers are reused in turn, as the host hands them out
    jobs = [(kind, ctx, k % 16, tag, data) for k, (kind, ctx, _, tag, data) in enumerate(jobs)]
    stim = os.path.join(build, f"two_ctx.s{seed}.stim")
    mbs = os.path.join(build, "two_ctx.mbs")
    log = os.path.join(build, f"two_ctx.s{seed}.log")
    nc.write_stim(stim, jobs)
    with open(mbs, "w") as f:
        f.write("\n".join(str(c) for c in mb_list) + "\n")
    run = subprocess.run([sim, f"+stim={stim}", f"+mbs={mbs}", f"+log={log}", f"+seed={seed}",
                          f"+fence_at={fence_at}", "+fence_ctx=1",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                         capture_output=True, text=True, timeout=300)
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        return [f"simulation failed: {(run.stdout + run.stderr)[-300:]}"]
    errors = []
    if fence_at:
        fenced = [line for line in open(log) if line.startswith("FENCE")]
        if len(fenced) != 1:
            errors.append(f"{len(fenced)} fences completed, expected 1")
        ctx0_jobs = [j for j in jobs if j[1] == 0]
        ctx0_done = [line for line in open(log) if line.startswith("DONE") and
                     int(line.split("job=")[1].split()[0]) in {j[2] for j in ctx0_jobs}]
        if len(ctx0_done) < len(ctx0_jobs):
            errors.append(f"context 0 has {len(ctx0_done)} results, expected {len(ctx0_jobs)}")
        _, expected = model(traced[0])
        outs0 = [int(line.split("poc=")[1].split()[0]) for line in open(log)
                 if line.startswith("PIC ctx=0 ")]
        if outs0 != expected:
            errors.append(f"ctx 0: output POCs {outs0} expected {expected}")
        return errors
    outs = {0: [], 1: []}
    for line in open(log):
        if line.startswith("PIC "):
            kv = dict(p.split("=", 1) for p in line.split()[1:])
            outs[int(kv["ctx"])].append(int(kv["poc"]))
        if line.startswith("TIMEOUT"):
            errors.append("testbench timed out")
    for c in (0, 1):
        _, expected = model(traced[c])
        if outs[c] != expected:
            errors.append(f"ctx {c}: output POCs {outs[c]} expected {expected}")
    dones = [line for line in open(log) if line.startswith("DONE")]
    if len(dones) != len(jobs):
        errors.append(f"{len(dones)} job results, expected {len(jobs)}")
    return errors


def run_unsupported(build, sim, seed):
    """A High 10 stream on context 2 between baseline jobs on context 0."""
    hi = nal_run.make_stream(build, "high10")
    base = nal_run.make_stream(build, "baseline")
    traced = nc.load_stream(base)
    ja = nal_run.au_jobs(nal_run.all_nals(base), 0, 1, 100)
    jb = nal_run.au_jobs(nal_run.all_nals(hi), 2, 1, 300)
    jobs = [nal_run.open_job(0, 0), nal_run.open_job(2, 0)] + ja[:2] + jb + ja[2:]
    jobs.append((JOB_FLUSH, 0, 0, 998, b""))
    jobs.append((JOB_FLUSH, 2, 0, 999, b""))
    jobs = [(kind, ctx, k % 16, tag, data) for k, (kind, ctx, _, tag, data) in enumerate(jobs)]
    stim = os.path.join(build, f"unsupported.s{seed}.stim")
    mbs = os.path.join(build, "unsupported.mbs")
    log = os.path.join(build, f"unsupported.s{seed}.log")
    nc.write_stim(stim, jobs)
    with open(mbs, "w") as f:
        f.write("\n".join(str(c) for c in slice_mbs(traced)) + "\n")
    run = subprocess.run([sim, f"+stim={stim}", f"+mbs={mbs}", f"+log={log}", f"+seed={seed}",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                         capture_output=True, text=True, timeout=300)
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        return [f"simulation failed: {(run.stdout + run.stderr)[-300:]}"]
    errors = []
    got = parse(log)
    _, expected = model(traced)
    outs0 = [int(p["poc"]) for p in got["pic_entries"] if p["ctx"] == "0"]
    if outs0 != expected:
        errors.append(f"ctx 0: output POCs {outs0} expected {expected}")
    if any(p["ctx"] == "2" for p in got["pic_entries"]):
        errors.append("context 2 output a picture")
    hi_jobs = {j[2] for j in jobs if j[1] == 2 and j[0] == 1 and j[4]}
    for d in got["dones"]:
        if int(d["job"]) in hi_jobs and (d["status"] != "5" or d["bad"] != d["slices"] or d["slices"] == "0"):
            errors.append(f"High 10 job {d['job']}: status {d['status']} slices {d['slices']} bad {d['bad']}")
    if len(got["dones"]) != len(jobs):
        errors.append(f"{len(got['dones'])} job results, expected {len(jobs)}")
    return errors


def run_case(build, sim, name, seed):
    if name == "unsupported":
        return run_unsupported(build, sim, seed)
    if name == "two_ctx":
        return run_two_ctx(build, sim, seed)
    if name == "fence":
        return run_two_ctx(build, sim, seed, fence_at=6000 * seed)
    bad = set()
    case_path = os.path.join(HERE, "..", "tests", "cases", name + ".264")
    if os.path.exists(case_path):
        traced = nc.load_stream(case_path)
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(nal_run.all_nals(case_path), 0, 1, 100)
    elif name == "damaged":
        jobs, _ = nal_run.case_damaged(build)
        traced = nal_run.case_damaged.kept
        bad = nal_run.case_damaged.bad
    else:
        path = nal_run.make_stream(build, name)
        traced = nc.load_stream(path)
        jobs = [nal_run.open_job(0, 0)] + nal_run.au_jobs(nal_run.all_nals(path), 0, 1, 100)
    decode_jobs = len(jobs) - 1
    jobs.append((JOB_FLUSH, 0, (1 + decode_jobs) % 16, 999, b""))
    stim = os.path.join(build, f"{name}.s{seed}.stim")
    mbs = os.path.join(build, f"{name}.mbs")
    log = os.path.join(build, f"{name}.s{seed}.log")
    nc.write_stim(stim, jobs)
    vcl = [k for k, n in enumerate(traced) if n.type in nc.VCL_TYPES]
    counts = slice_mbs(traced)
    good_counts = [c for k, c in zip(vcl, counts) if k not in bad]
    conceal = [(traced[k].get("first_mb_in_slice"), c) for k, c in zip(vcl, counts) if k in bad]
    with open(mbs, "w") as f:
        f.write("\n".join(str(c) for c in good_counts) + "\n")
    run = subprocess.run([sim, f"+stim={stim}", f"+mbs={mbs}", f"+log={log}", f"+seed={seed}",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                         capture_output=True, text=True, timeout=300)
    errors = []
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        errors.append(f"simulation failed: {(run.stdout + run.stderr)[-300:]}")
        return errors
    got = parse(log)
    pictures, outputs = model([n for k, n in enumerate(traced) if k not in bad])
    if got["conceal"] != conceal:
        errors.append(f"conceal runs {got['conceal']} expected {conceal}")
    expected_pocs = [p["poc_decoded"] for p in pictures]
    if [int(p["poc"]) for p in got["pics"]] != expected_pocs:
        errors.append(f"picture POCs {[int(p['poc']) for p in got['pics']]} expected {expected_pocs}")
    expected_lists = [s for p in pictures for s in p["slices"]]
    bad_jobs = len(bad)
    if len(got["slices"]) != len(expected_lists):
        errors.append(f"{len(got['slices'])} slice records, expected {len(expected_lists)}")
    for k, (g, e) in enumerate(zip(got["slices"], expected_lists)):
        for lst in (0, 1):
            exp_pocs = [x for x in e[lst] if x is not None]
            if g["refs"][lst] != exp_pocs:
                errors.append(f"slice {k}: list {lst} POCs {g['refs'][lst]} expected {exp_pocs}")
    got_out = [int(p["poc"]) for p in got["pic_entries"]]
    if got_out != outputs:
        errors.append(f"output POCs {got_out} expected {outputs}")
    if len(got["dones"]) != len(jobs):
        errors.append(f"{len(got['dones'])} job results, expected {len(jobs)}")
    concealed = [d for d in got["dones"] if d["status"] == "1" and d["bad"] == "1"]
    if len(concealed) != bad_jobs:
        errors.append(f"{len(concealed)} jobs CONCEALED with one bad slice, expected {bad_jobs}")
    for d in got["dones"]:
        if d not in concealed and (d["status"] != "0" or d["bad"] != "0"):
            errors.append(f"job {d['job']} status {d['status']} bad {d['bad']}")
    return errors


def main():
    build = sys.argv[1]
    sim = os.path.join(build, "obj", "tb_dpb")
    passed = failed = 0
    xfail = set()
    xfail_path = os.path.join(HERE, "..", "xfail.txt")
    if os.path.exists(xfail_path):
        for line in open(xfail_path):
            if line.strip() and not line.startswith("#"):
                xfail.add(line.split()[0])
    for name in ("baseline", "poc1", "main_b", "high_cqm", "damaged", "two_ctx", "fence", "unsupported", "qcif_main_refs_b",
                 "qcif_main_wp_pyramid", "qcif_high_cabac_b_wp", "written_b_lists", "written_marking",
                 "written_gap_poc1"):
        for seed in (1, 2):
            case_id = f"dpb.{name}.s{seed}"
            try:
                errors = run_case(build, sim, name, seed)
            except Exception as exc:  # a case that cannot run fails
                errors = [f"case could not run: {exc}"]
            for e in errors[:10]:
                print(f"  {e}")
            if errors and case_id in xfail:
                print(f"{case_id}: known issue")
                passed += 1
            elif errors:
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
