#!/usr/bin/env python3
"""Reference samples each picture's inter prediction reads, from the model's motion file."""
import sys
from collections import defaultdict

BLOCK_X = [0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12]
BLOCK_Y = [0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12]


def window(width, height, mv_x, mv_y):
    """Luma and chroma samples of the integer window one prediction block interpolates from."""
    luma = (width + (5 if mv_x & 3 else 0)) * (height + (5 if mv_y & 3 else 0))
    chroma = (width // 2 + (1 if mv_x & 7 else 0)) * (height // 2 + (1 if mv_y & 7 else 0))
    return luma + 2 * chroma


def blocks_of(motion, x0, y0, width, height):
    """Motion of the 4x4 blocks inside a rectangle, or None when they differ."""
    found = set()
    for index in range(16):
        if x0 <= BLOCK_X[index] < x0 + width and y0 <= BLOCK_Y[index] < y0 + height:
            found.add(motion[index])
    return found.pop() if len(found) == 1 else None


def split(motion, x0, y0, width, height):
    """Largest prediction blocks of equal motion, in the partition shapes of H.264."""
    if blocks_of(motion, x0, y0, width, height) is not None:
        return [(x0, y0, width, height)]
    if width == 4 and height == 4:
        return [(x0, y0, 4, 4)]
    if width == 16:
        for shape in ((16, 8), (8, 16)):
            halves = [(x0 + dx, y0 + dy, shape[0], shape[1])
                      for dx in range(0, 16, shape[0]) for dy in range(0, 16, shape[1])]
            if all(blocks_of(motion, *half) is not None for half in halves):
                return halves
        return [piece for dy in (0, 8) for dx in (0, 8) for piece in split(motion, x0 + dx, y0 + dy, 8, 8)]
    for shape in ((8, 4), (4, 8)):
        halves = [(x0 + dx, y0 + dy, shape[0], shape[1])
                  for dx in range(0, 8, shape[0]) for dy in range(0, 8, shape[1])]
        if all(blocks_of(motion, *half) is not None for half in halves):
            return halves
    return [(x0 + dx, y0 + dy, 4, 4) for dy in (0, 4) for dx in (0, 4)]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: window_samples.py motion.txt")
    samples = defaultdict(int)
    blocks = defaultdict(int)
    with open(sys.argv[1]) as motion_file:
        for line in motion_file:
            fields = [int(value) for value in line.split()]
            serial, intra = fields[0], fields[2]
            samples[serial] += 0
            if intra:
                continue
            for prediction_list in range(2):
                motion = []
                for index in range(16):
                    base = 3 + index * 6
                    reference = fields[base + prediction_list]
                    vector = (fields[base + 2 + 2 * prediction_list], fields[base + 3 + 2 * prediction_list])
                    motion.append((reference,) + vector if reference >= 0 else None)
                if all(entry is None for entry in motion):
                    continue
                for x0, y0, width, height in split(motion, 0, 0, 16, 16):
                    entry = motion[[i for i in range(16) if BLOCK_X[i] == x0 and BLOCK_Y[i] == y0][0]]
                    if entry is None:
                        continue
                    samples[serial] += window(width, height, entry[1], entry[2])
                    blocks[serial] += 1
    for serial in sorted(samples):
        print(f"serial {serial} samples {samples[serial]} blocks {blocks[serial]}")


if __name__ == "__main__":
    main()
