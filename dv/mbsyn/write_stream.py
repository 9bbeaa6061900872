#!/usr/bin/env python3
"""Write directed CAVLC streams for the ntv_mbsyn test.

pcm       4:2:0 IDR picture mixing I_PCM, Intra16x16 and Intra4x4 macroblocks,
          with mb_qp_delta values that wrap QPY
pcm_mono  the same in a 4:0:0 High profile picture
escape    three IDR pictures whose Intra4x4 blocks carry random levels up
          to 8000, so every level_prefix escape, suffixLength step and nC
          table is used
noise     an x264 High profile intra stream of noise at QP 1
mvd_wrap  a one-macroblock CABAC IDR picture, then a P picture whose
          horizontal mvd has a UEG3 suffix of order 15 and a magnitude of
          65,536, which is out of range
mvd_far_cavlc, mvd_far_cabac
          4x2 macroblocks at level 4.0: an IDR picture, then three P
          pictures of P_L0_16x16 macroblocks. The first two carry vectors
          near the level's vertical and then horizontal limits that
          alternate in sign between neighbors, so the mvds reach about
          twice those limits. The third carries mvds of exactly -32,768 and
          32,767, the ends of the mvd range.
"""
import os
import random
import re
import subprocess
import sys

from damage_stream import escape

WIDTH_MBS = 5
HEIGHT_MBS = 3


class BitWriter:
    def __init__(self):
        self.bits = []

    def u(self, width, value):
        self.bits += [(value >> (width - 1 - index)) & 1 for index in range(width)]

    def ue(self, value):
        code = value + 1
        length = code.bit_length()
        self.u(length - 1, 0)
        self.u(length, code)

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def aligned(self):
        return len(self.bits) % 8 == 0

    def trailing(self):
        self.u(1, 1)
        while not self.aligned():
            self.u(1, 0)

    def data(self):
        out = bytearray()
        for index in range(0, len(self.bits), 8):
            byte = 0
            for bit in self.bits[index:index + 8]:
                byte = (byte << 1) | bit
            out.append(byte)
        return bytes(out)


def nal(kind, writer):
    return b"\x00\x00\x00\x01" + escape(bytes([0x60 | kind]) + writer.data())


def parameter_sets(mono, width_mbs=WIDTH_MBS, height_mbs=HEIGHT_MBS, level=30):
    sps = BitWriter()
    sps.u(8, 100 if mono else 66)
    sps.u(8, 0)
    sps.u(8, level)
    sps.ue(0)
    if mono:
        sps.ue(0)  # chroma_format_idc
        sps.ue(0)
        sps.ue(0)
        sps.u(1, 0)
        sps.u(1, 0)
    sps.ue(0)  # log2_max_frame_num_minus4
    sps.ue(2)  # pic_order_cnt_type
    sps.ue(1)
    sps.u(1, 0)
    sps.ue(width_mbs - 1)
    sps.ue(height_mbs - 1)
    sps.u(1, 1)  # frame_mbs_only_flag
    sps.u(1, 1)
    sps.u(1, 0)
    sps.u(1, 0)
    sps.trailing()
    pps = BitWriter()
    pps.ue(0)
    pps.ue(0)
    pps.u(1, 0)  # CAVLC
    pps.u(1, 0)
    pps.ue(0)
    pps.ue(0)
    pps.ue(0)
    pps.u(1, 0)
    pps.u(2, 0)
    pps.se(0)
    pps.se(0)
    pps.se(0)
    pps.u(1, 1)
    pps.u(1, 0)
    pps.u(1, 0)
    pps.trailing()
    return nal(7, sps) + nal(8, pps)


def token_class(nc):
    return 0 if nc < 2 else 1 if nc < 4 else 2 if nc < 8 else 3


# coeff_token of TotalCoeff 0 per nC class, H.264 Table 9-5
EMPTY_TOKEN = [(1, 1), (2, 3), (4, 15), (6, 3)]


def load_tables():
    """CAVLC code tables as held by the ROM generator."""
    sys.path.insert(0, __file__.rsplit("/", 3)[0] + "/scripts")
    import gen_cavlc_rom
    return gen_cavlc_rom


def level_code_bits(level_code, suffix_length):
    """level_prefix and level_suffix of one levelCode, 7.3.5.3.3 read backwards."""
    if suffix_length == 0 and level_code < 14:
        return level_code, 0, 0
    if suffix_length == 0 and level_code < 30:
        return 14, 4, level_code - 14
    if suffix_length > 0 and level_code < (15 << suffix_length):
        return level_code >> suffix_length, suffix_length, level_code & ((1 << suffix_length) - 1)
    base = level_code - (15 << suffix_length) - (15 if suffix_length == 0 else 0)
    prefix = 15
    while True:
        offset = 0 if prefix == 15 else (1 << (prefix - 3)) - 4096
        if 0 <= base - offset < (1 << (prefix - 3)):
            return prefix, prefix - 3, base - offset
        prefix += 1


def residual_block(writer, tables, coeffs, nc):
    """Write residual_block_cavlc for 16 levels in scan order."""
    nonzero = [index for index in range(16) if coeffs[index]]
    total = len(nonzero)
    levels = [coeffs[index] for index in reversed(nonzero)]
    ones = 0
    while ones < min(3, total) and abs(levels[ones]) == 1:
        ones += 1
    table = token_class(nc)
    index = total * 4 + ones
    writer.u(tables.COEFF_TOKEN_LEN[table][index], tables.COEFF_TOKEN_BITS[table][index])
    if total == 0:
        return 0
    for level in levels[:ones]:
        writer.u(1, int(level < 0))
    suffix_length = 1 if total > 10 and ones < 3 else 0
    for position, level in enumerate(levels[ones:], start=ones):
        level_code = 2 * level - 2 if level > 0 else -2 * level - 1
        if position == ones and ones < 3:
            level_code -= 2
        prefix, size, suffix = level_code_bits(level_code, suffix_length)
        writer.u(prefix + 1, 1)
        writer.u(size, suffix)
        if suffix_length == 0:
            suffix_length = 1
        if abs(level) > (3 << (suffix_length - 1)) and suffix_length < 6:
            suffix_length += 1
    zeros = nonzero[-1] + 1 - total
    if total < 16:
        writer.u(tables.TOTAL_ZEROS_LEN[total - 1][zeros], tables.TOTAL_ZEROS_BITS[total - 1][zeros])
    for position in range(total - 1, 0, -1):
        if zeros == 0:
            break
        run = nonzero[position] - nonzero[position - 1] - 1
        row = min(zeros, 7) - 1
        writer.u(tables.RUN_LEN[row][run], tables.RUN_BITS[row][run])
        zeros -= run
    return total


def random_levels(rng, escape):
    """Levels of one 4x4 block in scan order."""
    coeffs = [0] * 16
    for index in rng.sample(range(16), rng.randrange(17)):
        if escape and rng.random() < 0.3:
            magnitude = rng.choice([rng.randrange(16, 400), rng.randrange(1000, 2100), rng.randrange(2100, 8000)])
        else:
            magnitude = rng.choice([1, 1, 1, 2, 3, rng.randrange(4, 40)])
        coeffs[index] = magnitude if rng.random() < 0.5 else -magnitude
    return coeffs


# luma4x4BlkIdx to raster position
BLOCK_RASTER = [0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15]

# coded_block_pattern to me(v) code for Intra_4x4 macroblocks, 4:2:0 and 4:0:0
INTRA_CBP = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46, 16, 3, 5, 10, 12, 19, 21, 26, 28, 35,
             37, 42, 44, 1, 2, 4, 8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41]
INTRA_MONO_CBP = [15, 0, 7, 11, 13, 14, 3, 5, 10, 12, 1, 2, 4, 8, 6, 9]


def intra_picture(mono, seed, escape_levels=False):
    rng = random.Random(seed)
    tables = load_tables()
    residual = escape_levels or seed > 1
    writer = BitWriter()
    writer.ue(0)  # first_mb_in_slice
    writer.ue(7)  # I slice
    writer.ue(0)
    writer.u(4, 0)  # frame_num
    writer.ue(0)  # idr_pic_id
    writer.u(1, 0)
    writer.u(1, 0)
    writer.se(0)  # slice_qp_delta
    writer.ue(1)  # deblocking off

    # Total coefficients of each macroblock's luma blocks in raster order
    totals = {}
    qp = 26
    for addr in range(WIDTH_MBS * HEIGHT_MBS):
        x, y = addr % WIDTH_MBS, addr // WIDTH_MBS
        kind = rng.choice(["pcm", "i16", "i4"]) if addr > 1 else ["pcm", "i16"][addr]
        if kind == "pcm":
            writer.ue(25)
            while not writer.aligned():
                writer.u(1, 0)
            for _ in range(256 if mono else 384):
                writer.u(8, rng.randrange(256))
            totals[addr] = [16] * 16
        elif kind == "i16":
            writer.ue(3)  # Intra16x16 DC prediction, no coded blocks
            if not mono:
                writer.ue(0)
            delta = rng.choice([-26, -13, 0, 7, 25])
            writer.se(delta)
            qp = (qp + delta + 52) % 52
            left = totals[addr - 1][3] if x > 0 else None
            top = totals[addr - WIDTH_MBS][12] if y > 0 else None
            if left is not None and top is not None:
                nc = (left + top + 1) >> 1
            else:
                nc = left if left is not None else (top if top is not None else 0)
            writer.u(EMPTY_TOKEN[token_class(nc)][0], EMPTY_TOKEN[token_class(nc)][1])
            totals[addr] = [0] * 16
        else:
            writer.ue(0)  # I_NxN, no 8x8 transform in these profiles' PPS
            # Border macroblocks keep the predicted (DC) mode, which needs no neighbor
            for _ in range(16):
                keep = (x == 0) or (y == 0) or (rng.random() < 0.5)
                writer.u(1, int(keep))
                if not keep:
                    writer.u(3, rng.randrange(8))
            if not mono:
                writer.ue(0 if (x == 0) or (y == 0) else rng.randrange(4))
            cbp = rng.randrange(16) if residual else 0
            writer.ue((INTRA_MONO_CBP if mono else INTRA_CBP).index(cbp))
            block_totals = [0] * 16
            if cbp:
                delta = rng.choice([-3, 0, 2])
                writer.se(delta)
                qp = (qp + delta + 52) % 52
                for block in range(16):
                    if not cbp & (1 << (block >> 2)):
                        continue
                    raster = BLOCK_RASTER[block]
                    bx, by = raster & 3, raster >> 2
                    left = block_totals[raster - 1] if bx > 0 else (totals[addr - 1][raster + 3] if x > 0 else None)
                    top = block_totals[raster - 4] if by > 0 else (
                        totals[addr - WIDTH_MBS][raster + 12] if y > 0 else None)
                    if left is not None and top is not None:
                        nc = (left + top + 1) >> 1
                    else:
                        nc = left if left is not None else (top if top is not None else 0)
                    block_totals[raster] = residual_block(writer, tables, random_levels(rng, escape_levels), nc)
            totals[addr] = block_totals
    writer.trailing()
    return nal(5, writer)


def model_tables():
    """rangeTabLPS and the state transitions, read from the reference model's source."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model", "cabac_engine.cpp")
    with open(path) as handle:
        text = handle.read()

    def numbers(name):
        body = re.search(name + r"[^=]*=\s*\{(.*?)\};", text, re.S).group(1)
        return [int(value) for value in re.findall(r"\d+", body)]

    lps = numbers("kRangeTabLps")
    return [lps[index:index + 4] for index in range(0, 256, 4)], numbers("kTransIdxLps"), numbers("kTransIdxMps")


def init_table():
    """(m, n) per ctxIdx for I slices and cabac_init_idc 0 to 2."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model", "tables", "cabac_init.txt")
    table = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            table[int(fields[0])] = [tuple(int(value) for value in pair.split(",")) for pair in fields[1:]]
    return table


class CabacWriter:
    """Arithmetic encoder of H.264 9.3.4.2, writing into a BitWriter."""

    def __init__(self, writer, column, qp):
        self.writer = writer
        self.range_lps, self.trans_lps, self.trans_mps = model_tables()
        self.state = {}
        self.mps = {}
        for ctx, pairs in init_table().items():
            m, n = pairs[column]
            pre = min(max(((m * qp) >> 4) + n, 1), 126)
            self.state[ctx] = 63 - pre if pre <= 63 else pre - 64
            self.mps[ctx] = 0 if pre <= 63 else 1
        self.low = 0
        self.range = 510
        self.first = True
        self.outstanding = 0

    def put(self, bit):
        if self.first:
            self.first = False
        else:
            self.writer.u(1, bit)
        while self.outstanding:
            self.writer.u(1, 1 - bit)
            self.outstanding -= 1

    def renorm(self):
        while self.range < 256:
            if self.low < 256:
                self.put(0)
            elif self.low >= 512:
                self.low -= 512
                self.put(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1

    def decision(self, ctx, bin_value):
        state = self.state[ctx]
        r_lps = self.range_lps[state][(self.range >> 6) & 3]
        self.range -= r_lps
        if bin_value != self.mps[ctx]:
            self.low += self.range
            self.range = r_lps
            if state == 0:
                self.mps[ctx] = 1 - self.mps[ctx]
            self.state[ctx] = self.trans_lps[state]
        else:
            self.state[ctx] = self.trans_mps[state]
        self.renorm()

    def bypass(self, bin_value):
        self.low <<= 1
        if bin_value:
            self.low += self.range
        if self.low >= 1024:
            self.put(1)
            self.low -= 1024
        elif self.low < 512:
            self.put(0)
        else:
            self.low -= 512
            self.outstanding += 1

    def terminate(self, bin_value):
        """end_of_slice_flag; a 1 flushes and writes the rbsp_stop_one_bit."""
        self.range -= 2
        if bin_value:
            self.low += self.range
            self.range = 2
            self.renorm()
            self.put((self.low >> 9) & 1)
            self.writer.u(1, (self.low >> 8) & 1)
            self.writer.u(1, 1)
        else:
            self.renorm()


def cabac_parameter_sets(width_mbs=1, height_mbs=1, level=30):
    sps = BitWriter()
    sps.u(8, 77)  # Main
    sps.u(8, 0)
    sps.u(8, level)
    sps.ue(0)
    sps.ue(0)  # log2_max_frame_num_minus4
    sps.ue(2)  # pic_order_cnt_type
    sps.ue(1)
    sps.u(1, 0)
    sps.ue(width_mbs - 1)
    sps.ue(height_mbs - 1)
    sps.u(1, 1)
    sps.u(1, 1)
    sps.u(1, 0)
    sps.u(1, 0)
    sps.trailing()
    pps = BitWriter()
    pps.ue(0)
    pps.ue(0)
    pps.u(1, 1)  # CABAC
    pps.u(1, 0)
    pps.ue(0)
    pps.ue(0)
    pps.ue(0)
    pps.u(1, 0)
    pps.u(2, 0)
    pps.se(0)
    pps.se(0)
    pps.se(0)
    pps.u(1, 1)
    pps.u(1, 0)
    pps.u(1, 0)
    pps.trailing()
    return nal(7, sps) + nal(8, pps)


def idr_slice_header():
    """Start an IDR I slice at macroblock 0 with the fields these streams share."""
    writer = BitWriter()
    writer.ue(0)
    writer.ue(7)
    writer.ue(0)
    writer.u(4, 0)
    writer.ue(0)  # idr_pic_id
    writer.u(1, 0)
    writer.u(1, 0)
    writer.se(0)
    writer.ue(1)
    return writer


def cabac_start(writer):
    while not writer.aligned():
        writer.u(1, 1)  # cabac_alignment_one_bit


def mvd_wrap_stream():
    qp = 26

    # IDR: one I_16x16_2_0_0 macroblock with an empty DC block
    idr = idr_slice_header()
    cabac_start(idr)
    encoder = CabacWriter(idr, 0, qp)
    for ctx, bin_value in ((3, 1), (None, 0), (6, 0), (7, 0), (9, 1), (10, 0)):
        if ctx is None:
            encoder.terminate(bin_value)
        else:
            encoder.decision(ctx, bin_value)
    encoder.decision(64, 0)  # intra_chroma_pred_mode
    encoder.decision(60, 0)  # mb_qp_delta
    encoder.decision(88, 0)  # coded_block_flag of the DC block, both neighbors missing
    encoder.terminate(1)
    while not idr.aligned():
        idr.u(1, 0)

    # P picture: P_L0_16x16 with mvd_l0 x of 9 + 65,527
    picture = BitWriter()
    picture.ue(0)
    picture.ue(5)
    picture.ue(0)
    picture.u(4, 1)
    picture.u(1, 0)  # num_ref_idx_active_override_flag
    picture.u(1, 0)  # ref_pic_list_modification_flag_l0
    picture.u(1, 0)  # adaptive_ref_pic_marking_mode_flag
    picture.ue(0)  # cabac_init_idc
    picture.se(0)
    picture.ue(1)
    cabac_start(picture)
    encoder = CabacWriter(picture, 1, qp)
    encoder.decision(11, 0)  # mb_skip_flag
    for ctx in (14, 15, 16):
        encoder.decision(ctx, 0)
    for ctx in (40, 43, 44, 45, 46, 46, 46, 46, 46):
        encoder.decision(ctx, 1)
    for _ in range(12):
        encoder.bypass(1)  # unary part, k from 3 to 15
    encoder.bypass(0)
    for _ in range(15):
        encoder.bypass(1)
    encoder.bypass(0)  # sign
    encoder.decision(47, 0)  # mvd_l0 y
    for ctx in (73, 74, 75, 76, 77):
        encoder.decision(ctx, 0)  # coded_block_pattern
    encoder.terminate(1)
    while not picture.aligned():
        picture.u(1, 0)
    return cabac_parameter_sets() + nal(5, idr) + b"\x00\x00\x00\x01" + escape(bytes([0x41]) + picture.data())


FAR_WIDTH_MBS = 4
FAR_HEIGHT_MBS = 2

# Vectors in quarter samples, inside the level 4.0 limits of H.264 Table A-1 (vertical -2,048
# to 2,047) and A.3.1 (horizontal -8,192 to 8,191)
FAR_VERTICAL = [(9, 2041), (-3, -2041), (-9, 2041), (2, -2041), (5, 2041), (-7, -2041), (4, 2041), (-1, -2041)]
FAR_HORIZONTAL = [(8100, 3), (-8100, -5), (8091, 7), (-8095, 1), (-8100, -2), (8100, 6), (-8088, -4), (8090, 2)]

# mvds at both ends of the range of H.264 7.4.5.1. The vectors they give leave the level's
# limits, which the syntax layer does not check.
FAR_EDGE_MVDS = [(32767, -32768), (-32768, 32767), (32767, 32767), (-32768, -32768), (-32768, 0), (0, 32767),
                 (32767, -1), (-1, -32768)]


def median(a, b, c):
    return max(min(a, b), min(max(a, b), c))


def far_neighbors(addr):
    """Macroblocks A, B and C (or D) of a 16x16 partition, None where not available (6.4.11.7)."""
    x, y = addr % FAR_WIDTH_MBS, addr // FAR_WIDTH_MBS
    left = addr - 1 if x > 0 else None
    top = addr - FAR_WIDTH_MBS if y > 0 else None
    if y > 0 and x + 1 < FAR_WIDTH_MBS:
        corner = addr - FAR_WIDTH_MBS + 1
    else:
        corner = addr - FAR_WIDTH_MBS - 1 if (y > 0 and x > 0) else None
    return left, top, corner


def far_predictor(vectors, addr):
    """mvpL0 of a P_L0_16x16 macroblock with refIdxL0 0 whose neighbors all use refIdxL0 0 (8.4.1.3)."""
    left, top, corner = far_neighbors(addr)
    if top is None and corner is None and left is not None:
        top = corner = left
    present = [index for index in (left, top, corner) if index is not None]
    if len(present) == 1:
        return vectors[present[0]]
    values = [vectors[index] if index is not None else (0, 0) for index in (left, top, corner)]
    return tuple(median(values[0][c], values[1][c], values[2][c]) for c in range(2))


def far_mvds(vectors):
    return [tuple(vectors[addr][c] - far_predictor(vectors, addr)[c] for c in range(2))
            for addr in range(len(vectors))]


def far_vectors(mvds):
    vectors = []
    for addr, mvd in enumerate(mvds):
        vectors.append((0, 0))
        vectors[addr] = tuple(far_predictor(vectors, addr)[c] + mvd[c] for c in range(2))
    return vectors


def far_pictures():
    pictures = [far_mvds(FAR_VERTICAL), far_mvds(FAR_HORIZONTAL), FAR_EDGE_MVDS]
    for mvds in pictures:
        print("write_stream: mvds {}".format(" ".join("{},{}".format(x, y) for x, y in mvds)))
    print("write_stream: vectors of the edge picture {}".format(
        " ".join("{},{}".format(x, y) for x, y in far_vectors(FAR_EDGE_MVDS))))
    return pictures


def p_slice_header(writer, frame_num, cabac):
    writer.ue(0)  # first_mb_in_slice
    writer.ue(5)  # P slice
    writer.ue(0)
    writer.u(4, frame_num)
    writer.u(1, 0)  # num_ref_idx_active_override_flag
    writer.u(1, 0)  # ref_pic_list_modification_flag_l0
    writer.u(1, 0)  # adaptive_ref_pic_marking_mode_flag
    if cabac:
        writer.ue(0)  # cabac_init_idc
    writer.se(0)  # slice_qp_delta
    writer.ue(1)  # deblocking off


def mvd_far_cavlc_stream():
    rng = random.Random(3)

    # IDR picture of I_PCM macroblocks of noise, so that the edges the vectors reach differ
    idr = idr_slice_header()
    for _ in range(FAR_WIDTH_MBS * FAR_HEIGHT_MBS):
        idr.ue(25)
        while not idr.aligned():
            idr.u(1, 0)
        for _ in range(384):
            idr.u(8, rng.randrange(256))
    idr.trailing()
    stream = parameter_sets(False, FAR_WIDTH_MBS, FAR_HEIGHT_MBS, 40) + nal(5, idr)

    # P pictures: mb_skip_run 0, P_L0_16x16, the mvd, coded_block_pattern 0
    for frame_num, mvds in enumerate(far_pictures(), 1):
        picture = BitWriter()
        p_slice_header(picture, frame_num, False)
        for mvd_x, mvd_y in mvds:
            picture.ue(0)
            picture.ue(0)
            picture.se(mvd_x)
            picture.se(mvd_y)
            picture.ue(0)
        picture.trailing()
        stream += nal(1, picture)
    return stream


def cabac_mvd(encoder, base, inc, value):
    """mvd_lX component: TU prefix with cMax 9, UEG3 suffix and sign (9.3.2.3)."""
    magnitude = abs(value)
    encoder.decision(base + inc, int(magnitude > 0))
    if magnitude == 0:
        return
    for index in range(1, 9):
        encoder.decision(base + min(index + 2, 6), int(magnitude > index))
        if magnitude <= index:
            break
    if magnitude >= 9:
        suffix = magnitude - 9
        k = 3
        while suffix >= (1 << k):
            encoder.bypass(1)
            suffix -= 1 << k
            k += 1
        encoder.bypass(0)
        for bit in range(k - 1, -1, -1):
            encoder.bypass((suffix >> bit) & 1)
    encoder.bypass(int(value < 0))


def mvd_far_cabac_stream():
    qp = 26
    count = FAR_WIDTH_MBS * FAR_HEIGHT_MBS

    # IDR picture of I_16x16_2_0_0 macroblocks with empty DC blocks
    idr = idr_slice_header()
    cabac_start(idr)
    encoder = CabacWriter(idr, 0, qp)
    for addr in range(count):
        left, top, _ = far_neighbors(addr)
        encoder.decision(3 + (left is not None) + (top is not None), 1)  # mb_type prefix
        encoder.terminate(0)
        for ctx, bin_value in ((6, 0), (7, 0), (9, 1), (10, 0)):
            encoder.decision(ctx, bin_value)
        encoder.decision(64, 0)  # intra_chroma_pred_mode
        encoder.decision(60, 0)  # mb_qp_delta
        # coded_block_flag of the DC block: 1 for a missing neighbor of an intra macroblock
        encoder.decision(85 + (left is None) + 2 * (top is None), 0)
        encoder.terminate(int(addr == count - 1))
    while not idr.aligned():
        idr.u(1, 0)
    stream = cabac_parameter_sets(FAR_WIDTH_MBS, FAR_HEIGHT_MBS, 40) + nal(5, idr)

    # P pictures: mb_skip_flag 0, P_L0_16x16, the mvd, coded_block_pattern 0
    for frame_num, mvds in enumerate(far_pictures(), 1):
        picture = BitWriter()
        p_slice_header(picture, frame_num, True)
        cabac_start(picture)
        encoder = CabacWriter(picture, 1, qp)
        for addr, mvd in enumerate(mvds):
            left, top, _ = far_neighbors(addr)
            encoder.decision(11 + (left is not None) + (top is not None), 0)  # mb_skip_flag
            for ctx in (14, 15, 16):
                encoder.decision(ctx, 0)
            for component, base in ((0, 40), (1, 47)):
                total = sum(abs(mvds[index][component]) for index in (left, top) if index is not None)
                cabac_mvd(encoder, base, 0 if total < 3 else (1 if total <= 32 else 2), mvd[component])
            # coded_block_pattern: a neighbor's 8x8 block with bit 0 counts, a missing one does not
            for block in range(4):
                inc_left = 1 if (block & 1) or left is not None else 0
                inc_top = 1 if (block & 2) or top is not None else 0
                encoder.decision(73 + inc_left + 2 * inc_top, 0)
            encoder.decision(77, 0)
            encoder.terminate(int(addr == count - 1))
        while not picture.aligned():
            picture.u(1, 0)
        stream += nal(1, picture)
    return stream


def main():
    kind, out = sys.argv[1], sys.argv[2]
    if kind in ("pcm", "pcm_mono"):
        mono = kind == "pcm_mono"
        with open(out, "wb") as handle:
            handle.write(parameter_sets(mono) + intra_picture(mono, 7))
    elif kind == "escape":
        with open(out, "wb") as handle:
            handle.write(parameter_sets(False) + b"".join(intra_picture(False, seed, True) for seed in (11, 12, 13)))
    elif kind == "mvd_wrap":
        with open(out, "wb") as handle:
            handle.write(mvd_wrap_stream())
    elif kind in ("mvd_far_cavlc", "mvd_far_cabac"):
        with open(out, "wb") as handle:
            handle.write(mvd_far_cavlc_stream() if kind == "mvd_far_cavlc" else mvd_far_cabac_stream())
    elif kind == "noise":
        subprocess.run(
            ["ffmpeg", "-hide_banner", "-loglevel", "error", "-nostdin", "-y", "-f", "lavfi", "-i",
             "nullsrc=size=64x48:rate=25,geq=lum='random(1)*255':cb='random(2)*255':cr='random(3)*255'",
             "-frames:v", "3", "-pix_fmt", "yuv420p", "-c:v", "libx264", "-profile:v", "high", "-threads", "1",
             "-x264-params", "threads=1:qp=1:cabac=0:8x8dct=1:keyint=1:bframes=0", "-f", "h264", out],
            check=True)
    else:
        sys.exit("write_stream: unknown kind {}".format(kind))
    print("write_stream: wrote {} stream {}".format(kind, out))


if __name__ == "__main__":
    main()
