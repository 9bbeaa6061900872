#!/usr/bin/env python3
"""Compare decoded 4:2:0 frames with ffmpeg's decode of the same stream."""

import argparse
import json
import shutil
import subprocess
import sys
import tempfile

import numpy as np


def probe_size(stream):
    result = subprocess.run(
        ["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
         "stream=width,height", "-of", "json", stream],
        check=True, capture_output=True, text=True)
    info = json.loads(result.stdout)["streams"][0]
    return int(info["width"]), int(info["height"])


def ffmpeg_frames(stream, path, skip_loop_filter):
    command = ["ffmpeg", "-v", "error", "-y"]
    if skip_loop_filter:
        command += ["-skip_loop_filter", "all"]
    command += ["-i", stream, "-f", "rawvideo", "-pix_fmt", "yuv420p", path]
    subprocess.run(command, check=True)


def split_frames(data, width, height):
    frame_bytes = width * height * 3 // 2
    count = len(data) // frame_bytes
    frames = []
    for index in range(count):
        frame = data[index * frame_bytes:(index + 1) * frame_bytes]
        luma = frame[:width * height].reshape(height, width)
        cb = frame[width * height:width * height * 5 // 4].reshape(height // 2, width // 2)
        cr = frame[width * height * 5 // 4:].reshape(height // 2, width // 2)
        frames.append((luma, cb, cr))
    return frames, len(data) % frame_bytes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stream", help="Annex B stream")
    parser.add_argument("decoded", help="raw 4:2:0 frames in output order")
    parser.add_argument("--coded", metavar="WxH",
                        help="size of the decoded frames before cropping "
                             "(default: the cropped size rounded up to macroblocks)")
    parser.add_argument("--frames", type=int, default=0,
                        help="compare only the first FRAMES frames")
    parser.add_argument("--skip-loop-filter", action="store_true",
                        help="decode without deblocking, which matches only up to the "
                             "first inter picture")
    args = parser.parse_args()

    # Fail, never skip, when the independent decoder is missing
    if shutil.which("ffmpeg") is None or shutil.which("ffprobe") is None:
        print("compare: ffmpeg is not installed")
        print("0 passed, 1 failed")
        return 1

    width, height = probe_size(args.stream)
    if args.coded:
        coded_width, coded_height = (int(v) for v in args.coded.split("x"))
    else:
        coded_width, coded_height = (width + 15) // 16 * 16, (height + 15) // 16 * 16
    print(f"compare: {args.stream} is {width}x{height}, decoded frames are "
          f"{coded_width}x{coded_height}")

    with tempfile.NamedTemporaryFile(suffix=".yuv") as reference_file:
        ffmpeg_frames(args.stream, reference_file.name, args.skip_loop_filter)
        reference_data = np.fromfile(reference_file.name, dtype=np.uint8)
    reference, _ = split_frames(reference_data, width, height)
    decoded, leftover = split_frames(np.fromfile(args.decoded, dtype=np.uint8),
                                     coded_width, coded_height)

    if args.frames:
        reference = reference[:args.frames]
        decoded = decoded[:args.frames]

    passed = 0
    failed = 0
    if leftover:
        print(f"compare: {args.decoded} ends with {leftover} bytes of a partial frame")
        failed += 1
    if len(decoded) != len(reference):
        print(f"compare: {len(decoded)} decoded frames, ffmpeg has {len(reference)}")
        failed += 1

    for index in range(min(len(decoded), len(reference))):
        mismatches = []
        for plane, name in enumerate(("Y", "Cb", "Cr")):
            ours = decoded[index][plane]
            theirs = reference[index][plane]
            ours = ours[:theirs.shape[0], :theirs.shape[1]]
            diff = np.argwhere(ours != theirs)
            if len(diff):
                y, x = diff[0]
                mismatches.append(
                    f"{name} {len(diff)} samples differ, first at x={x} y={y} "
                    f"(macroblock {x // (16 if plane == 0 else 8)},"
                    f"{y // (16 if plane == 0 else 8)}): {ours[y, x]} vs {theirs[y, x]}")
        if mismatches:
            failed += 1
            print(f"compare: frame {index} MISMATCH: " + "; ".join(mismatches))
        else:
            passed += 1
            print(f"compare: frame {index} matches")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, KeyError, IndexError, subprocess.CalledProcessError) as error:
        print(f"compare: cannot run: {error}")
        print("0 passed, 1 failed")
        sys.exit(1)
