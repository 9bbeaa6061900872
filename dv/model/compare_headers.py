#!/usr/bin/env python3
"""Compare the model's header syntax with ffmpeg's trace_headers output."""
import re
import subprocess
import sys

SKIP = {"forbidden_zero_bit", "nal_ref_idc", "nal_unit_type", "rbsp_stop_one_bit",
        "rbsp_alignment_zero_bit", "cabac_alignment_one_bit"}
LINE = re.compile(r"\]\s+\d+\s+(\S+)\s+\S+\s+=\s+(-?\d+)\s*$")


def ffmpeg_units(stream):
    """Header NAL units from ffmpeg as (nal type, [(name, value)])."""
    result = subprocess.run(["ffmpeg", "-hide_banner", "-i", stream, "-c", "copy", "-bsf:v",
                             "trace_headers", "-f", "null", "-"],
                            capture_output=True, text=True, check=True)
    units = []
    started = False
    for line in result.stderr.splitlines():
        if "trace_headers" not in line:
            continue
        if "Packet:" in line:
            started = True
            continue
        if not started:
            continue
        match = LINE.search(line)
        if not match:
            continue
        name = re.sub(r"\[.*", "", match.group(1))
        value = int(match.group(2))
        if name == "forbidden_zero_bit":
            units.append([None, []])
            continue
        if not units:
            continue
        if name == "nal_unit_type":
            units[-1][0] = value
        if name not in SKIP:
            units[-1][1].append((name, value))
    return [(kind, elements) for kind, elements in units if kind in (1, 5, 7, 8)]


def model_units(model, stream):
    result = subprocess.run([model, "--headers", stream], capture_output=True, text=True, check=True)
    units = []
    for line in result.stdout.splitlines():
        name, value = line.split(maxsplit=1)
        if name == "nal":
            units.append((int(value), []))
        elif name == "error":
            units[-1][1].append(("error", value)) if units else units.append((0, [("error", value)]))
        else:
            units[-1][1].append((name, int(value)))
    return units


def main():
    model, stream = sys.argv[1], sys.argv[2]
    reference = ffmpeg_units(stream)
    ours = model_units(model, stream)
    if len(reference) != len(ours):
        print(f"headers: {len(ours)} NAL units in the model, {len(reference)} in ffmpeg")
        return 1
    elements = 0
    for index, ((kind_ref, ref), (kind, got)) in enumerate(zip(reference, ours)):
        if kind_ref != kind or ref != got:
            for position, pair in enumerate(zip(ref, got)):
                if pair[0] != pair[1]:
                    print(f"headers: NAL unit {index} (type {kind}) element {position}: "
                          f"ffmpeg {pair[0]}, model {pair[1]}")
                    break
            else:
                print(f"headers: NAL unit {index} (type {kind}): {len(got)} elements in the model, "
                      f"{len(ref)} in ffmpeg")
            return 1
        elements += len(got)
    print(f"headers: {len(ours)} NAL units, {elements} syntax elements equal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
