#!/usr/bin/env python3
"""Interleave the vectors of two contexts picture by picture.

Each input folder holds vectors of one context from make_vectors.py. The
output feeds the pictures of both contexts alternately, as the front end does
when it takes jobs of two streams in turn, and keeps each context's expected
ring words and slice outcomes.
"""
import sys

REC_PIC = 1


def read_lines(folder, name):
    with open(folder + "/" + name) as handle:
        return [line for line in handle.read().splitlines() if line]


def pictures(folder):
    """Record lines and data lines of each picture, in order."""
    records = read_lines(folder, "recw.hex")
    data = read_lines(folder, "bits.hex")
    groups = []
    data_index = 0
    for line in records:
        ctx, job, first, last, word = line.split()
        kind = int(word[-2:], 16)
        if first == "1" and kind == REC_PIC:
            groups.append(([], []))
        if not groups:
            sys.exit("merge_vectors: {} does not start with a picture record".format(folder))
        groups[-1][0].append(line)
        # A slice record's last word brings that slice's data words
        if last == "1" and groups[-1][0] and slice_record(groups[-1][0]):
            while data_index < len(data):
                groups[-1][1].append(data[data_index])
                data_index += 1
                if data[data_index - 1].split()[3] == "1":
                    break
    if data_index != len(data):
        sys.exit("merge_vectors: {} has data words without a slice record".format(folder))
    return groups


def slice_record(lines):
    """Whether the record ending with the last of lines is a slice record."""
    for line in reversed(lines):
        fields = line.split()
        if fields[2] == "1":
            return int(fields[4][-2:], 16) == 2
    return False


def main():
    first, second, out = sys.argv[1], sys.argv[2], sys.argv[3]
    groups = [pictures(first), pictures(second)]
    records, data = [], []
    for index in range(max(len(groups[0]), len(groups[1]))):
        for stream in groups:
            if index < len(stream):
                records += stream[index][0]
                data += stream[index][1]
    for name, lines in (("recw.hex", records), ("bits.hex", data)):
        with open(out + "/" + name, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    for name in ("slices.txt", "ring.hex"):
        with open(out + "/" + name, "w") as handle:
            handle.write("\n".join(read_lines(first, name) + read_lines(second, name)) + "\n")
    print("merge_vectors: {} and {} pictures, {} record words, {} data words".format(
        len(groups[0]), len(groups[1]), len(records), len(data)))


if __name__ == "__main__":
    main()
