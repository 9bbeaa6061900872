#!/usr/bin/env python3
# Synthesis parts scheduled by memory
import argparse
import os
import shutil
import signal
import subprocess
import sys
import time

PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024
POLL_SECONDS = 2.0


def read_table(path, column=1):
    table = {}
    if not path or not os.path.exists(path):
        return table
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] == "part":
                continue
            if len(fields) > column and fields[column] != "-":
                table[fields[0]] = int(float(fields[column]))
    return table


def available_mb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) // 1024
    raise RuntimeError("parts: no MemAvailable in /proc/meminfo")


def group_memory_mb(group):
    # Sum the proportional memory of every process of one process group, so that the pages
    # the flow's processes share are counted once
    total_kb = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                stat = handle.read()
            fields = stat[stat.rindex(")") + 2:].split()
            if int(fields[2]) != group:
                continue
            with open(f"/proc/{entry}/smaps_rollup") as handle:
                for line in handle:
                    if line.startswith("Pss:"):
                        total_kb += int(line.split()[1])
                        break
        except (OSError, ValueError, IndexError):
            continue
    return total_kb // 1024


def log(message):
    print(f"parts: {message}", flush=True)


def read_keys(path):
    keys = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                keys[fields[0]] = fields[1]
    return keys


def key_of(base):
    # A netlist counts only with the key file written after its synthesis finished
    path = os.path.join(base, "1_2_yosys.key")
    if not os.path.exists(path) or not os.path.exists(os.path.join(base, "1_2_yosys.v")):
        return None
    with open(path) as handle:
        return handle.read().strip()


def find_reuse(part, key, folders):
    # Look in the layout of make synth-<unit> and in the parts folder of make synth
    for folder in [folder for folder in folders.split(":") if folder]:
        for base in (os.path.join(folder, part, "results/asap7", part, "base"),
                     os.path.join(folder, "ntv_top_parts", part, "results/asap7", part, "base")):
            if key_of(base) == key:
                return base
    return None


def take(source, target):
    # Copy the key last, so that an interrupted copy is not taken for a netlist
    os.makedirs(target, exist_ok=True)
    for name in ("1_2_yosys.v", "1_2_yosys.sdc"):
        path = os.path.join(source, name)
        if os.path.exists(path):
            shutil.copyfile(path, os.path.join(target, name) + ".new")
            os.replace(os.path.join(target, name) + ".new", os.path.join(target, name))
    shutil.copyfile(os.path.join(source, "1_2_yosys.key"), os.path.join(target, "1_2_yosys.key"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts-dir", required=True)
    parser.add_argument("--budget-mb", type=int, default=9000)
    parser.add_argument("--reserve-mb", type=int, default=2048,
                        help="memory left free for the other jobs of the machine")
    parser.add_argument("--default-mb", type=int, default=1200)
    parser.add_argument("--margin", type=float, default=1.15)
    parser.add_argument("--max-jobs", type=int, default=0)
    parser.add_argument("--table", help="measured peaks shipped with the flow")
    parser.add_argument("--record", help="peaks measured by this run")
    parser.add_argument("--command", help="command per part, {part} replaced")
    parser.add_argument("--keys", required=True, help="part and key per line")
    parser.add_argument("--reuse", default="", help="work folders to take netlists from, colon separated")
    parser.add_argument("--check", action="store_true",
                        help="only take what is up to date or reusable; exit 3 when a part is left")
    parser.add_argument("parts", nargs="+")
    args = parser.parse_args()

    # Merge the shipped peaks with the ones measured here, the larger one wins
    estimate = read_table(args.table)
    for part, peak in read_table(args.record).items():
        estimate[part] = max(peak, estimate.get(part, 0))
    minutes = read_table(args.table, 2)
    minutes.update(read_table(args.record, 2))

    def need_mb(part):
        return int(estimate.get(part, args.default_mb) * args.margin)

    def killed(part, code):
        if code < 0 or code in (137, 143):
            return True
        path = os.path.join(args.parts_dir, part, "synth.log")
        if not os.path.exists(path):
            return False
        with open(path, errors="replace") as handle:
            text = handle.read()[-20000:]
        # The flow's time wrapper reports a kill of Yosys as a signal, and make as a plain error
        return "Killed" in text or "Error 137" in text or "terminated by signal 9" in text

    def netlist(part):
        return os.path.join(args.parts_dir, part, "results/asap7", part, "base")

    keys = read_keys(args.keys)

    def up_to_date(part):
        return key_of(netlist(part)) == keys[part]

    # Skip the parts whose netlist has the key of their sources, and copy the ones that
    # another work folder has with that key
    pending = []
    for part in args.parts:
        if part not in keys:
            log(f"{part} has no key in {args.keys}")
            return 1
        if up_to_date(part):
            log(f"{part} up to date")
            continue
        source = find_reuse(part, keys[part], args.reuse)
        if source:
            take(source, netlist(part))
            log(f"{part} taken from {source}")
            continue
        pending.append(part)
    if args.check:
        if pending:
            log(f"{len(pending)} parts to synthesize: {' '.join(pending)}")
            return 3
        return 0
    if not args.command or not args.record:
        log("synthesis needs --command and --record")
        return 1
    for part in pending:
        design = os.path.join(netlist(part), "1_1_yosys_canonicalize.rtlil")
        if not os.path.exists(design):
            log(f"{part} has no design at {design}")
            return 1
    # Start the longest parts first, so that none of them is left to run alone at the end,
    # then the largest of those not timed yet
    pending.sort(key=lambda part: (minutes.get(part, 0), need_mb(part)), reverse=True)
    log(f"{len(pending)} parts to run, budget {args.budget_mb} MB")

    running = {}
    failed = []
    retried = set()
    records = read_table(args.record)
    record_minutes = read_table(args.record, 2)

    def write_record():
        with open(args.record, "w") as handle:
            handle.write("part peak_mb minutes\n")
            for part in sorted(records):
                handle.write(f"{part} {records[part]} {record_minutes.get(part, '-')}\n")

    def stop_all(signum, frame):
        for job in running.values():
            os.killpg(job["process"].pid, signal.SIGCONT)
            os.killpg(job["process"].pid, signal.SIGTERM)
        sys.exit(1)

    def pause(part, job, pausing):
        os.killpg(job["process"].pid, signal.SIGSTOP if pausing else signal.SIGCONT)
        job["paused"] = pausing
        verb = "paused" if pausing else "resumed"
        log(f"{part} {verb} at {job['live']} MB, {live_total} MB held by every part")

    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    while pending or running:
        # Track the live memory of every part
        for part, job in running.items():
            job["live"] = group_memory_mb(job["process"].pid)
            job["peak"] = max(job["peak"], job["live"])
        live_total = sum(job["live"] for job in running.values())

        # Stop the youngest growing part while the parts hold more than the budget, and let
        # the oldest stopped one go on once its own charge fits again
        active = sorted((job["start"], part) for part, job in running.items() if not job["paused"])
        stopped = sorted((job["start"], part) for part, job in running.items() if job["paused"])
        if live_total > args.budget_mb and len(active) > 1:
            part = active[-1][1]
            pause(part, running[part], True)
        elif stopped:
            part = stopped[0][1]
            room = args.budget_mb - live_total + running[part]["live"]
            if not active or min(need_mb(part), args.budget_mb) <= room:
                pause(part, running[part], False)

        # Collect finished parts
        for part in [part for part, job in running.items() if job["process"].poll() is not None]:
            job = running.pop(part)
            code = job["process"].returncode
            elapsed = (time.time() - job["start"]) / 60
            # Keep the peak of a part that finished or was killed for memory, the only runs
            # that reached their largest size
            if code == 0 or killed(part, code):
                records[part] = max(job["peak"], records.get(part, 0))
                estimate[part] = max(job["peak"], estimate.get(part, 0))
                write_record()
            if code == 0:
                record_minutes[part] = round(elapsed)
                write_record()
                log(f"{part} finished in {elapsed:.1f} min, peak {job['peak']} MB")
                continue
            # A killed part runs again alone, once
            if killed(part, code) and part not in retried:
                log(f"{part} killed (code {code}) after {elapsed:.1f} min, peak {job['peak']} MB,"
                    " queued to run alone")
                retried.add(part)
                estimate[part] = args.budget_mb
                pending.insert(0, part)
                continue
            log(f"{part} failed (code {code}) after {elapsed:.1f} min, peak {job['peak']} MB")
            failed.append(part)

        # Start the largest part that fits the budget and the free memory
        held = sum(max(need_mb(part), job["live"]) for part, job in running.items())
        free = available_mb() - args.reserve_mb
        for part in list(pending):
            if args.max_jobs and len(running) >= args.max_jobs or stopped:
                break
            # Another run may have finished the part meanwhile
            if up_to_date(part):
                pending.remove(part)
                log(f"{part} up to date")
                continue
            need = min(need_mb(part), args.budget_mb)
            if running and (held + need > args.budget_mb or need > free):
                continue
            pending.remove(part)
            command = args.command.replace("{part}", part)
            process = subprocess.Popen(command, shell=True, start_new_session=True)
            running[part] = {"process": process, "start": time.time(), "peak": 0, "live": 0,
                             "paused": False}
            held += need
            free -= need
            log(f"{part} started, {need} MB reserved, {held} MB of {args.budget_mb} MB held")
        time.sleep(POLL_SECONDS)

    if failed:
        log(f"failed: {' '.join(failed)}")
        return 1
    log("every part finished")
    return 0


if __name__ == "__main__":
    sys.exit(main())
