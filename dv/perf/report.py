#!/usr/bin/env python3
"""Per-picture performance figures of a dv/perf run against the targets of the requirements."""
import re
import sys
from pathlib import Path

BACK_END_TARGET = 150.0
DECODER_TARGET = 163.0
READ_RATIO_TARGET = 2.5
BINS_TARGET = 1.6
SLICE_TYPES = {"0": "P", "1": "B", "2": "I"}


def read_bins(path):
    """Slices of the model's bin file: picture serial, slice type and residual bins."""
    slices = []
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("slice "):
            fields = dict(item.split("=", 1) for item in line.split()[1:])
            current = {"pic": int(fields["pic"]), "type": fields["type"]}
        elif line.startswith("end ") and current is not None:
            fields = dict(item.split("=", 1) for item in line.split()[1:])
            current["residual_bins"] = int(fields["residual_bins"])
            slices.append(current)
            current = None
    return slices


def main():
    build = Path(sys.argv[1])
    failures = []
    decoder_cycles = 0
    decoder_mbs = 0
    intra_bins = 0
    intra_cycles = 0
    for stream in sys.argv[2:]:
        work = build / stream
        log_path = work / "tb.log"
        if not log_path.exists():
            failures.append(f"{stream}: no testbench log")
            continue
        log = log_path.read_text(errors="replace")
        result = re.search(r"^RESULT: (\w+)", log, re.M)
        print(f"perf: {stream}: testbench {result.group(1) if result else 'ended without a result'}")
        if not result or result.group(1) != "PASS":
            failures.append(f"{stream}: the decode does not match (see {log_path})")
            for line in re.findall(r"^tb_top: ERROR .*$", log, re.M)[:3]:
                print(f"perf: {stream}:   {line[7:]}")
        for line in re.findall(r"^.*(?:%Error|Assertion failed).*$", log, re.M)[:2]:
            print(f"perf: {stream}:   {line}")
        if not re.search(r"^perf: read latency \d+ cycles", log, re.M):
            failures.append(f"{stream}: the testbench did not run in performance mode")
            continue
        coded = re.search(r"^recon: coded size (\d+)x(\d+)", (work / "recon.log").read_text(), re.M)
        picture_mbs = int(coded.group(1)) // 16 * (int(coded.group(2)) // 16)
        windows = {}
        for line in (work / "windows.txt").read_text().splitlines():
            fields = line.split()
            windows[int(fields[1])] = int(fields[3])
        slices = read_bins(work / "cabac_bins.txt")
        # The back end target is for the inter streams, the bin rate target for all-intra ones
        all_intra = all(entry["type"] == "2" for entry in slices)
        types = {}
        for entry in slices:
            types.setdefault(entry["pic"], SLICE_TYPES.get(entry["type"], entry["type"]))

        # Back end and prediction reads per picture
        stream_bytes = 0
        stream_used = 0
        pattern = (r"^perf: back end picture (\d+) serial (\d+) cycles (\d+) stage_busy (\d+) "
                   r"pulses (\d+) refc_bytes (\d+)")
        for index, serial, cycles, busy, _, refc_bytes in re.findall(pattern, log, re.M):
            serial = int(serial)
            per_mb = int(cycles) / picture_mbs
            line = (f"perf: {stream} picture {index} (serial {serial}, {types.get(serial, '?')}): "
                    f"back end {per_mb:.1f} cycles per macroblock, stages busy {int(busy) / picture_mbs:.1f}")
            if per_mb > BACK_END_TARGET and not all_intra:
                failures.append(f"{stream} serial {serial}: back end {per_mb:.1f} cycles per macroblock")
            used = windows.get(serial, 0)
            if used > 0:
                line += f", prediction reads {refc_bytes} bytes for {used} samples used, {int(refc_bytes) / used:.2f}"
                stream_bytes += int(refc_bytes)
                stream_used += used
            print(line)
        if stream_used:
            ratio = stream_bytes / stream_used
            print(f"perf: {stream}: prediction reads {ratio:.2f} times the samples used over the measured pictures")
            if ratio >= READ_RATIO_TARGET:
                failures.append(f"{stream}: prediction reads {ratio:.2f} times the samples used")
        started = len(re.findall(r"^perf: back end picture", log, re.M))
        if started < len(types):
            failures.append(f"{stream}: the back end started {started} of {len(types)} pictures")

        # Front end per picture
        for index, cycles in re.findall(r"^perf: front end picture (\d+) cycles (-?\d+)", log, re.M):
            print(f"perf: {stream} picture {index}: front end {int(cycles) / picture_mbs:.1f} cycles per macroblock")

        # Residual bins per cycle in intra slices, matched to the model's slices in order
        measured = re.findall(r"^perf: cabac slice (\d+) intra (\d) macroblocks (\d+) residual_cycles (\d+)", log, re.M)
        if len(measured) != len(slices):
            failures.append(f"{stream}: {len(measured)} CABAC slices measured, the model has {len(slices)}")
        for (index, intra, _, cycles), entry in zip(measured, slices):
            if intra == "1" and int(cycles) > 0:
                if all_intra:
                    intra_bins += entry["residual_bins"]
                    intra_cycles += int(cycles)
                print(f"perf: {stream} slice {index} (serial {entry['pic']}, I): {entry['residual_bins']} residual bins "
                      f"in {cycles} cycles, {entry['residual_bins'] / int(cycles):.2f} bins per cycle")

        # Whole decoder per picture: from the previous picture's last write (the DECODE command for
        # the first) to this picture's, so front end and picture queue waits count where they fall
        command = re.search(r"^perf: decode command at cycle (\d+)", log, re.M)
        done = re.findall(r"^perf: picture done serial (\d+) aborted (\d) at cycle (\d+)", log, re.M)
        if command and done:
            previous = int(command.group(1))
            for index, (serial, aborted, at) in enumerate(done):
                serial = int(serial)
                per_mb = (int(at) - previous) / picture_mbs
                note = ", abandoned" if aborted == "1" else ""
                print(f"perf: {stream} picture {index} (serial {serial}, {types.get(serial, '?')}): "
                      f"whole decoder {per_mb:.1f} cycles per macroblock{note}")
                previous = int(at)
            if len(done) < len(types):
                failures.append(f"{stream}: {len(done)} of {len(types)} pictures finished")
        else:
            failures.append(f"{stream}: no picture finished")

        # Whole decoder over the stream
        decode = re.search(r"^perf: decode cycles (-?\d+)", log, re.M)
        if decode and int(decode.group(1)) > 0:
            mbs = picture_mbs * len(types)
            decoder_cycles += int(decode.group(1))
            decoder_mbs += mbs
            print(f"perf: {stream}: whole decoder {int(decode.group(1)) / mbs:.1f} cycles per macroblock over {mbs} macroblocks")
            if int(decode.group(1)) / mbs > DECODER_TARGET:
                failures.append(f"{stream}: whole decoder {int(decode.group(1)) / mbs:.1f} cycles per macroblock")
        else:
            capped = re.search(r"^perf: capped at (\d+) cycles", log, re.M)
            reason = f"capped at {capped.group(1)} cycles" if capped else "never retired"
            failures.append(f"{stream}: the DECODE {reason}")

    if decoder_mbs:
        per_mb = decoder_cycles / decoder_mbs
        print(f"perf: whole decoder over every stream {per_mb:.1f} cycles per macroblock (target {DECODER_TARGET:.0f})")
        if per_mb > DECODER_TARGET:
            failures.append(f"whole decoder {per_mb:.1f} cycles per macroblock")
    if intra_cycles:
        rate = intra_bins / intra_cycles
        print(f"perf: residual bins per cycle in the slices of all-intra streams {rate:.2f} (target {BINS_TARGET})")
        if rate < BINS_TARGET:
            failures.append(f"residual bins per cycle {rate:.2f}")
    else:
        failures.append("no slice of an all-intra CABAC stream was measured")
    for failure in failures:
        print(f"perf: MISSED {failure}")
    print(f"perf: {'PASS' if not failures else 'FAIL'}, {len(failures)} targets missed or not measured")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
