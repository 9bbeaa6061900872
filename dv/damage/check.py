#!/usr/bin/env python3
"""Clean-slice comparison of a damaged stream."""

# Samples next to an edge with a macroblock outside the clean set that are not compared. The
# luma filter changes three samples and its inner edges can carry that further, so the whole
# macroblock is left out in that direction. The chroma filter changes one sample and its inner
# edge does not read it.
LUMA_BAND = 16
CHROMA_BAND = 1


def split_nals(data):
    """Return (begin, end) of every NAL unit payload, start codes and trailing zeros excluded."""
    starts = []
    i = 0
    while True:
        i = data.find(b"\x00\x00\x01", i)
        if i < 0:
            break
        starts.append(i + 3)
        i += 3
    units = []
    for k, begin in enumerate(starts):
        end = starts[k + 1] - 3 if k + 1 < len(starts) else len(data)
        while end > begin and data[end - 1] == 0:
            end -= 1
        units.append((begin, end))
    return units


def rbsp_prefix(data, begin, end, count=16):
    """First bytes of the RBSP after the NAL header, with emulation prevention removed."""
    out = bytearray()
    zeros = 0
    for b in data[begin + 1:end]:
        if zeros >= 2 and b == 3:
            zeros = 0
            continue
        zeros = zeros + 1 if b == 0 else 0
        out.append(b)
        if len(out) >= count:
            break
    return bytes(out)


def first_mb(data, begin, end):
    """first_mb_in_slice of a slice NAL unit, or -1 when it cannot be read."""
    bits = "".join(f"{b:08b}" for b in rbsp_prefix(data, begin, end))
    zeros = 0
    while zeros < len(bits) and bits[zeros] == "0":
        zeros += 1
    if 2 * zeros + 1 > len(bits):
        return -1
    return int(bits[zeros:2 * zeros + 1], 2) - 1


class Nal:
    def __init__(self, data, begin, end, index):
        self.index = index
        self.begin = begin
        self.end = end
        self.header = data[begin] if end > begin else 0
        self.type = self.header & 31
        self.ref = (self.header >> 5) & 3
        self.vcl = self.type in (1, 5)
        self.first_mb = first_mb(data, begin, end) if self.vcl else -1
        self.au = -1


def access_units(data):
    """NAL units of a clean stream grouped into access units: (nals, units) with the byte range of each unit."""
    nals = [Nal(data, b, e, i) for i, (b, e) in enumerate(split_nals(data))]
    units = []
    previous_vcl = True
    for nal in nals:
        starts = (nal.type in (6, 7, 8, 9) or (nal.vcl and nal.first_mb == 0)) and previous_vcl
        if starts or not units:
            units.append([])
        units[-1].append(nal)
        nal.au = len(units) - 1
        previous_vcl = nal.vcl
    ranges = []
    for k, unit in enumerate(units):
        start = 0 if k == 0 else unit[0].begin - 3
        stop = units[k + 1][0].begin - 3 if k + 1 < len(units) else len(data)
        ranges.append((start, stop))
    return nals, units, ranges


def read_report(path):
    """Actions of damage.py per input NAL unit: 'clean', 'drop', 'truncate N' or 'noise N'."""
    actions = []
    for line in open(path):
        fields = line.split()
        if len(fields) >= 4:
            actions.append((int(fields[2]), " ".join(fields[3:])))
    return actions


def damaged_layout(clean, damaged, nals, units, ranges, report):
    """Per clean NAL unit: unchanged or not, and its begin in the damaged stream; and the
    job ranges of the damaged stream, one per access unit that kept any byte."""
    unchanged = []
    begins = []
    if report is None:
        for k, nal in enumerate(nals):
            stop = nals[k + 1].begin if k + 1 < len(nals) else len(clean)
            unchanged.append(clean[nal.begin - 3:stop] == damaged[nal.begin - 3:stop])
            begins.append(nal.begin)
        jobs = [(k, start, stop) for k, (start, stop) in enumerate(ranges)]
        return unchanged, begins, jobs
    offset = 0
    for nal, (length, action) in zip(nals, report):
        if action == "drop":
            unchanged.append(False)
            begins.append(-1)
            continue
        kept = int(action.split()[1]) if action.startswith("truncate") else length
        unchanged.append(action == "clean")
        begins.append(offset + 4)
        offset += 4 + kept
    jobs = []
    for k, unit in enumerate(units):
        kept = [begins[n.index] for n in unit if begins[n.index] >= 0]
        if kept:
            jobs.append((k, kept[0] - 4, 0))
    jobs = [(k, start, (jobs[i + 1][1] if i + 1 < len(jobs) else len(damaged)))
            for i, (k, start, _) in enumerate(jobs)]
    return unchanged, begins, jobs


def checked_slices(clean, damaged, pic_mbs, report=None):
    """Slices that are undamaged and reference nothing damaged: {au: [(first_mb, end_mb)]},
    with the job list of the damaged stream."""
    nals, units, ranges = access_units(clean)
    unchanged, begins, jobs = damaged_layout(clean, damaged, nals, units, ranges, report)

    # NAL units of the damaged stream that are not exact copies, by access unit
    copies = {begins[n.index] for n in nals if unchanged[n.index]}
    foreign = {}
    for begin, end in split_nals(damaged):
        if begin in copies or end <= begin or damaged[begin] & 0x80:
            continue
        for k, start, stop in jobs:
            if start <= begin < stop:
                foreign.setdefault(k, []).append(damaged[begin])
                break

    checked = {}
    ps_bad = False
    ref_bad = False
    for k, unit in enumerate(units):
        vcl = [n for n in unit if n.vcl]
        headers = foreign.get(k, [])

        # Parameter sets damaged here or earlier spoil the rest of the stream
        if any(n.type in (7, 8) and not unchanged[n.index] for n in unit):
            ps_bad = True
        if any(h & 31 in (7, 8) for h in headers):
            ps_bad = True
        if vcl and vcl[0].type == 5:
            ref_bad = False
        if vcl and not ps_bad and not ref_bad:
            ordered = sorted(vcl, key=lambda n: n.first_mb)
            for i, nal in enumerate(ordered):
                end = ordered[i + 1].first_mb if i + 1 < len(ordered) else pic_mbs
                if unchanged[nal.index] and 0 <= nal.first_mb < end:
                    checked.setdefault(k, []).append((nal.first_mb, end))

        # A damaged reference picture, or anything that may act as one, spoils later pictures
        reference = any(n.ref for n in vcl)
        if reference and any(not unchanged[n.index] for n in vcl):
            ref_bad = True
        if any(h & 31 in (1, 5) and (h >> 5 & 3 or h & 31 == 5) for h in headers):
            ref_bad = True
    return checked, jobs


def read_dump(path):
    """Pictures written by the testbench: list of dicts with tag, poc, errmb, emap and yuv."""
    pictures = []
    current = None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "pic":
            current = {"tag": int(fields[3]), "poc": int(fields[5]), "slot": int(fields[7]),
                       "errmb": int(fields[9]), "ctx": int(fields[11]) if len(fields) > 11 else 2}
            pictures.append(current)
        elif fields[0] == "emap" and current is not None:
            current["emap"] = bytes.fromhex(fields[1]) if len(fields) > 1 else b""
        elif fields[0] == "yuv" and current is not None:
            current["yuv"] = bytes.fromhex(fields[1]) if len(fields) > 1 else b""
    return pictures


def read_dump_ring(path):
    """Ring words the front end wrote, as integers with byte 0 in bits 7 to 0."""
    for line in open(path):
        if line.startswith("ring"):
            return [int(word, 16) for word in line.split()[1:]]
    return []


# Slice record word 0: end_mb_valid in bit 155 and end_mb in bits 154 to 139
END_MB_MASK = ((1 << 17) - 1) << 139
KINDS = {1: "picture", 2: "slice", 3: "macroblock", 4: "conceal run", 5: "end", 6: "abort"}


def ring_difference(model_path, words):
    """Compare the front end's ring words with the model's record stream, leaving aside the
    end_mb fields of slice records. Returns (slice records whose end_mb differs, first other
    difference as text or None)."""
    data = open(model_path, "rb").read()
    expected = [int.from_bytes(data[i:i + 32], "little") for i in range(0, len(data) - 31, 32)]
    end_mb_only = 0
    record = 0
    start = 0
    picture = -1
    slice_at = "no slice"
    for index, want in enumerate(expected):
        if index == start:
            head = want
            record += 1
            start = index + max(1, (want >> 8) & 0xFF)
            if head & 0xFF == 1:
                picture += 1
                slice_at = "no slice"
            elif head & 0xFF == 2:
                slice_at = f"slice {(head >> 48) & 0xFFFF} at macroblock {(head >> 64) & 0xFFFF}"
        if index >= len(words):
            return end_mb_only, f"the front end wrote {len(words)} ring words, the model {len(expected)}"
        got = words[index]
        kind = head & 0xFF
        if got != want and kind == 2 and index == start - ((head >> 8) & 0xFF):
            if (got ^ want) & ~END_MB_MASK == 0:
                end_mb_only += 1
                continue
        if got != want:
            # Job numbers of picture records are not compared, as in the clean tests
            if kind == 1 and (got ^ want) & ~(0xF << 56) == 0:
                continue
            where = f"record {record} ({KINDS.get(kind, kind)})"
            if kind == 3:
                where += f" of macroblock {(head >> 16) & 0xFFFF}"
            where += f", picture record {picture}, {slice_at}"
            return end_mb_only, (f"ring word {index}, {where} word {index - (start - ((head >> 8) & 0xFF))}: "
                                 f"front end {got:064x}, model {want:064x}")
    if len(words) > len(expected):
        return end_mb_only, f"the front end wrote {len(words)} ring words, the model {len(expected)}"
    return end_mb_only, None


def compare_slice(actual, expected, width, height, first, end, in_set):
    """Count differing samples of macroblocks first to end - 1, leaving out the bands next to
    edges shared with macroblocks outside the checked set. Returns (count, first difference,
    samples compared)."""
    width_mbs = width // 16
    height_mbs = height // 16
    luma = width * height
    count = 0
    compared = 0
    where = None
    for mb in range(first, end):
        mb_x = mb % width_mbs
        mb_y = mb // width_mbs
        outside = {}
        for name, nx, ny in (("left", mb_x - 1, mb_y), ("right", mb_x + 1, mb_y),
                             ("top", mb_x, mb_y - 1), ("bottom", mb_x, mb_y + 1)):
            outside[name] = (0 <= nx < width_mbs and 0 <= ny < height_mbs and
                             not in_set[ny * width_mbs + nx])
        for plane in range(3):
            size = 16 if plane == 0 else 8
            band = LUMA_BAND if plane == 0 else CHROMA_BAND
            stride = width if plane == 0 else width // 2
            base = 0 if plane == 0 else luma + (plane - 1) * luma // 4
            for y in range(size):
                if (outside["top"] and y < band) or (outside["bottom"] and y >= size - band):
                    continue
                row = base + (mb_y * size + y) * stride + mb_x * size
                for x in range(size):
                    if (outside["left"] and x < band) or (outside["right"] and x >= size - band):
                        continue
                    compared += 1
                    if actual[row + x] != expected[row + x]:
                        if where is None:
                            where = (plane, mb_x * size + x, mb_y * size + y, actual[row + x],
                                     expected[row + x])
                        count += 1
    return count, where, compared


def first_damaged_unit(clean, damaged, report=None):
    """Index of the first access unit of the clean stream that lost or changed a NAL unit, or
    that a NAL unit of the damaged stream that is not an exact copy falls into."""
    nals, units, ranges = access_units(clean)
    unchanged, begins, jobs = damaged_layout(clean, damaged, nals, units, ranges, report)
    first = len(units)
    for nal in nals:
        if not unchanged[nal.index]:
            first = min(first, nal.au)
    copies = {begins[n.index] for n in nals if unchanged[n.index]}
    for begin, end in split_nals(damaged):
        if begin in copies or end <= begin:
            continue
        for k, start, stop in jobs:
            if start <= begin < stop:
                first = min(first, k)
                break
    return first, jobs


def picture_difference(got, want, width, height):
    """Macroblocks whose samples differ between two cropped 4:2:0 pictures. Returns (count of
    differing macroblocks, first one as (x, y)) in frame macroblock units."""
    if len(got) != len(want):
        return -1, None
    width_mbs = (width + 15) // 16
    height_mbs = (height + 15) // 16
    luma = width * height
    bad = set()
    for plane in range(3):
        shift = 0 if plane == 0 else 1
        stride = width >> shift
        rows = height >> shift
        base = 0 if plane == 0 else luma + (plane - 1) * (luma // 4)
        size = 16 >> shift
        for y in range(rows):
            row = base + y * stride
            if got[row:row + stride] == want[row:row + stride]:
                continue
            for x in range(stride):
                if got[row + x] != want[row + x]:
                    bad.add((y // size) * width_mbs + x // size)
    if not bad:
        return 0, None
    first = min(bad)
    return len(bad), (first % width_mbs, first // width_mbs)
