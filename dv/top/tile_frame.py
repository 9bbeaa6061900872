#!/usr/bin/env python3
"""Write one 4:2:0 frame as a DPB slot image in the tiled page layout."""

import argparse
import sys

import numpy as np

PAGE_BYTES = 2048
CHROMA_OFFSET = 1024


def block_row_and_line(y, rows, field):
    """Block row and line of line y of a page whose blocks have rows rows."""
    if not field:
        return y // 4, y % 4
    return (y % 2) * (rows // 2) + (y // 2) // 4, (y // 2) % 4


def tile(luma, cb, cr, width_mbs, height_mbs, field):
    page_columns = (width_mbs + 1) // 2
    page_rows = (height_mbs + 1) // 2
    image = np.zeros(page_columns * page_rows * PAGE_BYTES, dtype=np.uint8)

    # Luma: 64-byte blocks of 16 samples by 4 lines, two blocks across a page
    for y in range(height_mbs * 16):
        for x0 in range(0, width_mbs * 16, 16):
            page = (y // 32) * page_columns + x0 // 32
            block_row, line = block_row_and_line(y % 32, 8, field)
            block = block_row * 2 + (x0 % 32) // 16
            start = page * PAGE_BYTES + block * 64 + line * 16
            image[start:start + 16] = luma[y, x0:x0 + 16]

    # Chroma: Cb and Cr interleaved, 8 pairs by 4 lines per block
    for y in range(height_mbs * 8):
        for x0 in range(0, width_mbs * 8, 8):
            page = (y // 16) * page_columns + x0 // 16
            block_row, line = block_row_and_line(y % 16, 4, field)
            block = block_row * 2 + (x0 % 16) // 8
            start = page * PAGE_BYTES + CHROMA_OFFSET + block * 64 + line * 16
            pairs = np.empty(16, dtype=np.uint8)
            pairs[0::2] = cb[y, x0:x0 + 8]
            pairs[1::2] = cr[y, x0:x0 + 8]
            image[start:start + 16] = pairs
    return image


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("frames", help="raw 4:2:0 frames")
    parser.add_argument("width", type=int)
    parser.add_argument("height", type=int)
    parser.add_argument("index", type=int, help="frame to write")
    parser.add_argument("output", help="slot image")
    parser.add_argument("--field", action="store_true",
                        help="layout without frame_mbs_only_flag, one field per block")
    args = parser.parse_args()

    width_mbs = (args.width + 15) // 16
    height_mbs = (args.height + 15) // 16
    frame_bytes = args.width * args.height * 3 // 2
    data = np.fromfile(args.frames, dtype=np.uint8,
                       count=frame_bytes, offset=args.index * frame_bytes)
    if len(data) != frame_bytes:
        print(f"tile: {args.frames} has no frame {args.index}")
        return 1

    # Pad to whole macroblocks by repeating the last row and column
    area = args.width * args.height
    planes = []
    for plane, (start, w, h) in enumerate([(0, args.width, args.height),
                                           (area, args.width // 2, args.height // 2),
                                           (area * 5 // 4, args.width // 2, args.height // 2)]):
        scale = 16 if plane == 0 else 8
        samples = data[start:start + w * h].reshape(h, w)
        planes.append(np.pad(samples, ((0, height_mbs * scale - h), (0, width_mbs * scale - w)),
                             mode="edge"))
    tile(*planes, width_mbs, height_mbs, args.field).tofile(args.output)
    print(f"tile: frame {args.index} written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
