// Stream writer for marking and POC cases
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "cabac_encoder.h"
#include "cabac_engine.h"
#include "cavlc_tables.h"

namespace {

const unsigned kWidthMbs = 11;
const unsigned kHeightMbs = 9;

class BitWriter {
 public:
  std::vector<uint8_t> bytes;

  void u(unsigned n, uint32_t v) {
    for (int i = int(n) - 1; i >= 0; i--) bit((v >> i) & 1);
  }
  void ue(uint32_t v) {
    uint64_t code = uint64_t(v) + 1;
    unsigned length = 0;
    while ((code >> length) > 1) length++;
    u(length, 0);
    for (int i = int(length); i >= 0; i--) bit(unsigned(code >> i) & 1);
  }
  void se(int32_t v) { ue(v > 0 ? uint32_t(2 * v - 1) : uint32_t(-2 * v)); }
  void bit(unsigned b) {
    if (count_ % 8 == 0) bytes.push_back(0);
    if (b) bytes.back() |= uint8_t(0x80 >> (count_ % 8));
    count_++;
  }
  bool aligned() const { return count_ % 8 == 0; }
  void trailing() {
    bit(1);
    while (!aligned()) bit(0);
  }

 private:
  unsigned count_ = 0;
};

// NAL unit with a start code and emulation prevention
void put_nal(std::vector<uint8_t>& out, unsigned ref_idc, unsigned type, const std::vector<uint8_t>& rbsp) {
  out.insert(out.end(), {0, 0, 0, 1, uint8_t((ref_idc << 5) | type)});
  unsigned zeros = 0;
  for (uint8_t b : rbsp) {
    if (zeros >= 2 && b <= 3) {
      out.push_back(3);
      zeros = 0;
    }
    out.push_back(b);
    zeros = b == 0 ? zeros + 1 : 0;
  }
}

struct SeqOptions {
  unsigned poc_type = 0;
  bool gaps_allowed = false;
  unsigned max_num_ref_frames = 4;
  std::vector<int> offset_for_ref_frame;
  int offset_for_non_ref_pic = 0;
  unsigned max_dec_frame_buffering = 4;
  unsigned max_num_reorder_frames = 0;
  bool fields = false;  // field pictures: 176x160 coded, cropped to 144 lines
  bool mbaff = false;   // with fields: frame pictures are MBAFF frames
  bool deblock = false;  // with fields: keep the loop filter on
  unsigned level = 30;
};

// Macroblock rows of one picture
unsigned picture_rows(const SeqOptions& o) { return o.fields ? 5 : kHeightMbs; }

std::vector<uint8_t> sps(const SeqOptions& o) {
  BitWriter w;
  w.u(8, 77);  // Main
  w.u(8, 0);   // constraint flags and reserved bits
  w.u(8, o.level);
  w.ue(0);
  w.ue(0);  // log2_max_frame_num_minus4
  w.ue(o.poc_type);
  if (o.poc_type == 0) w.ue(4);
  if (o.poc_type == 1) {
    w.u(1, 0);
    w.se(o.offset_for_non_ref_pic);
    w.se(0);
    w.ue(unsigned(o.offset_for_ref_frame.size()));
    for (int v : o.offset_for_ref_frame) w.se(v);
  }
  w.ue(o.max_num_ref_frames);
  w.u(1, o.gaps_allowed);
  w.ue(kWidthMbs - 1);
  w.ue(picture_rows(o) - 1);
  w.u(1, o.fields ? 0 : 1);  // frame_mbs_only_flag
  if (o.fields) w.u(1, o.mbaff ? 1 : 0);  // mb_adaptive_frame_field_flag
  w.u(1, 1);                 // direct_8x8_inference_flag
  w.u(1, o.fields ? 1 : 0);  // frame_cropping_flag
  if (o.fields) {
    w.ue(0);
    w.ue(0);
    w.ue(0);
    w.ue(4);  // 16 lines in units of 4
  }

  // VUI with only the bitstream restriction, so that every decoder bumps alike
  w.u(1, 1);
  for (int i = 0; i < 5; i++) w.u(1, 0);  // aspect, overscan, video signal, chroma loc, timing
  w.u(1, 0);                              // nal_hrd
  w.u(1, 0);                              // vcl_hrd
  w.u(1, 0);                              // pic_struct_present_flag
  w.u(1, 1);                              // bitstream_restriction_flag
  w.u(1, 1);
  w.ue(0);
  w.ue(0);
  w.ue(15);
  w.ue(15);
  w.ue(o.max_num_reorder_frames);
  w.ue(o.max_dec_frame_buffering);
  w.trailing();
  return w.bytes;
}

std::vector<uint8_t> pps(bool cabac = false) {
  BitWriter w;
  w.ue(0);
  w.ue(0);
  w.u(1, cabac);
  w.u(1, 0);
  w.ue(0);    // one slice group
  w.ue(0);
  w.ue(0);
  w.u(1, 0);  // weighted_pred_flag
  w.u(2, 0);
  w.se(0);    // pic_init_qp 26
  w.se(0);
  w.se(0);
  w.u(1, 1);  // deblocking_filter_control_present_flag
  w.u(1, 0);
  w.u(1, 0);
  w.trailing();
  return w.bytes;
}

struct Mmco {
  unsigned op;
  unsigned a;
  unsigned b;
};

struct ListMod {
  unsigned idc;
  unsigned value;
};

struct Picture {
  bool idr = false;
  unsigned ref_idc = 2;
  unsigned frame_num = 0;
  unsigned poc_lsb = 0;
  int delta_poc0 = 0;
  unsigned num_refs = 1;
  std::vector<ListMod> mods;
  std::vector<Mmco> mmcos;
  unsigned pcm_rows = 0;  // rows of I_PCM macroblocks at the top; the rest is inter
  unsigned seed = 0;
  bool b_slice = false;
  unsigned num_refs_l1 = 1;
  bool field = false;
  bool bottom = false;
  bool direct = false;    // B slices: B_Direct_16x16 for every macroblock that is not I_PCM
  bool temporal = false;  // B slices: temporal direct
  int far_mv_y = 0;       // P slices with one reference: every inter macroblock takes (0, far_mv_y)
};

// One slice per picture: I_PCM rows with a picture-specific pattern, then inter macroblocks
std::vector<uint8_t> slice(const SeqOptions& o, const Picture& p) {
  BitWriter w;
  w.ue(0);
  w.ue(p.idr ? 7 : (p.b_slice ? 6 : 5));
  w.ue(0);
  w.u(4, p.frame_num);
  if (o.fields) {
    w.u(1, p.field);
    if (p.field) w.u(1, p.bottom);
  }
  if (p.idr) w.ue(0);
  if (o.poc_type == 0) w.u(8, p.poc_lsb);
  if (o.poc_type == 1) w.se(p.delta_poc0);
  if (p.b_slice) w.u(1, p.temporal ? 0 : 1);  // direct_spatial_mv_pred_flag
  if (!p.idr) {
    w.u(1, 1);  // num_ref_idx_active_override_flag
    w.ue(p.num_refs - 1);
    if (p.b_slice) w.ue(p.num_refs_l1 - 1);
    w.u(1, p.mods.empty() ? 0 : 1);
    if (!p.mods.empty()) {
      for (const ListMod& m : p.mods) {
        w.ue(m.idc);
        w.ue(m.value);
      }
      w.ue(3);
    }
    if (p.b_slice) w.u(1, 0);  // ref_pic_list_modification_flag_l1
  }
  if (p.ref_idc) {
    if (p.idr) {
      w.u(1, 0);
      w.u(1, 0);
    } else {
      w.u(1, p.mmcos.empty() ? 0 : 1);
      if (!p.mmcos.empty()) {
        for (const Mmco& m : p.mmcos) {
          w.ue(m.op);
          if (m.op == 1 || m.op == 3) w.ue(m.a);
          if (m.op == 2) w.ue(m.a);
          if (m.op == 3 || m.op == 6) w.ue(m.b);
          if (m.op == 4) w.ue(m.a);
        }
        w.ue(0);
      }
    }
  }
  w.se(0);  // slice_qp_delta

  // Field pictures are written without the loop filter, which differs at field macroblock edges
  if (o.fields && !o.deblock) {
    w.ue(1);
  } else {
    w.ue(0);
    w.se(0);
    w.se(0);
  }

  // Macroblocks
  unsigned rows = p.field ? picture_rows(o) : (o.fields ? 2 * picture_rows(o) : kHeightMbs);
  for (unsigned mb = 0; mb < kWidthMbs * rows; mb++) {
    unsigned x = mb % kWidthMbs;
    unsigned y = mb / kWidthMbs;
    bool pcm = p.idr || y < p.pcm_rows;
    if (!p.idr) w.ue(0);  // mb_skip_run
    if (pcm) {
      w.ue(p.idr ? 25 : (p.b_slice ? 48 : 30));
      while (!w.aligned()) w.bit(0);
      for (unsigned i = 0; i < 384; i++) {
        unsigned sx = i < 256 ? i % 16 : (i - 256) % 64 % 8;
        unsigned sy = i < 256 ? i / 16 : (i - 256) % 64 / 8;
        unsigned v = (p.seed * 37 + x * 29 + y * 53 + sx * 5 + sy * 3 + (i >= 256 ? 90 : 0)) % 200;
        w.u(8, 20 + v);
      }
      continue;
    }
    if (p.b_slice && p.direct) {
      w.ue(0);  // B_Direct_16x16
      w.ue(0);  // coded_block_pattern 0
      continue;
    }
    if (p.b_slice) {
      // B_L0_16x16, B_L1_16x16 or B_Bi_16x16, spread over every entry of both lists
      unsigned type = 1 + (x + 2 * y + p.seed) % 3;
      w.ue(type);
      unsigned refs[2] = {(x + y + p.seed) % p.num_refs, (x + 2 * y) % p.num_refs_l1};
      unsigned counts[2] = {p.num_refs, p.num_refs_l1};
      for (unsigned list = 0; list < 2; list++)
        if ((type == 1 && list == 0) || (type == 2 && list == 1) || type == 3) {
          if (counts[list] == 2)
            w.u(1, refs[list] ? 0 : 1);
          else if (counts[list] > 2)
            w.ue(refs[list]);
        }
      for (unsigned list = 0; list < 2; list++)
        if ((type == 1 && list == 0) || (type == 2 && list == 1) || type == 3) {
          w.se(int((x + p.seed + list) % 3) - 1);
          w.se(int((y + p.seed) % 5) - 2);
        }
      w.ue(0);  // coded_block_pattern 0
      continue;
    }
    w.ue(0);  // P_L0_16x16

    // One far vector for the whole picture: the predictor is zero only at the first inter macroblock
    if (p.far_mv_y != 0) {
      bool first_inter = x == 0 && y == p.pcm_rows;
      w.se(0);
      w.se(first_inter ? p.far_mv_y : 0);
      w.ue(0);  // coded_block_pattern 0
      continue;
    }
    unsigned ref = (x + y + p.seed) % p.num_refs;
    if (p.num_refs > 1) {
      if (p.num_refs == 2)
        w.u(1, ref ? 0 : 1);
      else
        w.ue(ref);
    }
    w.se(int((x + p.seed) % 3) - 1);
    w.se(int((y + p.seed) % 5) - 2);
    w.ue(0);  // coded_block_pattern 0
  }
  w.trailing();
  return w.bytes;
}

std::vector<uint8_t> stream(const SeqOptions& o, const std::vector<Picture>& pictures) {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps());
  for (const Picture& p : pictures) put_nal(out, p.ref_idc, p.idr ? 5 : 1, slice(o, p));
  return out;
}

// Long-term references through MMCO 3, 4, 6, 2, 1 and 5, with list modification by long-term number
std::vector<uint8_t> marking_stream() {
  SeqOptions o;
  o.max_num_ref_frames = 4;
  o.max_dec_frame_buffering = 4;
  std::vector<Picture> pics(9);
  pics[0].idr = true;
  pics[0].seed = 1;

  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].pcm_rows = 3;
  pics[1].seed = 2;
  pics[1].mmcos = {{4, 2, 0}, {3, 0, 0}};

  pics[2].frame_num = 2;
  pics[2].poc_lsb = 4;
  pics[2].num_refs = 2;
  pics[2].mods = {{2, 0}};
  pics[2].pcm_rows = 2;
  pics[2].seed = 3;
  pics[2].mmcos = {{6, 0, 1}};

  pics[3].frame_num = 3;
  pics[3].poc_lsb = 6;
  pics[3].num_refs = 3;
  pics[3].mods = {{0, 1}, {2, 1}};
  pics[3].pcm_rows = 2;
  pics[3].seed = 4;
  pics[3].mmcos = {{2, 0, 0}, {1, 1, 0}};

  pics[4].frame_num = 4;
  pics[4].poc_lsb = 8;
  pics[4].num_refs = 2;
  pics[4].pcm_rows = 1;
  pics[4].seed = 5;
  pics[4].mmcos = {{5, 0, 0}};

  pics[5].frame_num = 1;
  pics[5].poc_lsb = 2;
  pics[5].pcm_rows = 2;
  pics[5].seed = 6;

  pics[6].frame_num = 2;
  pics[6].poc_lsb = 4;
  pics[6].ref_idc = 0;
  pics[6].num_refs = 2;
  pics[6].pcm_rows = 1;
  pics[6].seed = 7;

  pics[7].frame_num = 2;
  pics[7].poc_lsb = 6;
  pics[7].num_refs = 2;
  pics[7].pcm_rows = 1;
  pics[7].seed = 8;

  pics[8].frame_num = 3;
  pics[8].poc_lsb = 8;
  pics[8].num_refs = 3;
  pics[8].mods = {{0, 0}};
  pics[8].pcm_rows = 2;
  pics[8].seed = 9;
  return stream(o, pics);
}

// POC type 1 with a non-reference picture and a frame_num gap
std::vector<uint8_t> gap_stream() {
  SeqOptions o;
  o.poc_type = 1;
  o.gaps_allowed = true;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  o.max_num_reorder_frames = 1;
  o.offset_for_ref_frame = {2, 4};
  o.offset_for_non_ref_pic = -1;
  std::vector<Picture> pics(6);
  pics[0].idr = true;
  pics[0].seed = 11;

  pics[1].frame_num = 1;
  pics[1].pcm_rows = 2;
  pics[1].seed = 12;

  pics[2].frame_num = 2;
  pics[2].ref_idc = 0;
  pics[2].pcm_rows = 1;
  pics[2].seed = 13;

  pics[3].frame_num = 2;
  pics[3].num_refs = 2;
  pics[3].pcm_rows = 2;
  pics[3].seed = 14;

  // frame_num 3 and 4 are missing; the list is modified so that only decoded pictures are used
  pics[4].frame_num = 5;
  pics[4].num_refs = 1;
  pics[4].mods = {{0, 2}};
  pics[4].pcm_rows = 3;
  pics[4].seed = 15;

  pics[5].frame_num = 6;
  pics[5].num_refs = 1;
  pics[5].pcm_rows = 1;
  pics[5].seed = 16;
  return stream(o, pics);
}


// B lists with a long-term entry, including the swap of list 1 when it equals list 0
std::vector<uint8_t> b_list_stream() {
  SeqOptions o;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 4;
  o.max_num_reorder_frames = 2;
  std::vector<Picture> pics(6);
  pics[0].idr = true;
  pics[0].seed = 21;

  pics[1].frame_num = 1;
  pics[1].poc_lsb = 8;
  pics[1].pcm_rows = 3;
  pics[1].seed = 22;
  pics[1].mmcos = {{4, 1, 0}, {6, 0, 0}};

  pics[2].frame_num = 2;
  pics[2].poc_lsb = 16;
  pics[2].num_refs = 2;
  pics[2].pcm_rows = 2;
  pics[2].seed = 23;

  // Between the short-term references
  pics[3].frame_num = 3;
  pics[3].poc_lsb = 4;
  pics[3].ref_idc = 0;
  pics[3].b_slice = true;
  pics[3].num_refs = 3;
  pics[3].num_refs_l1 = 3;
  pics[3].pcm_rows = 1;
  pics[3].seed = 24;

  // After every reference, so that list 1 starts as a copy of list 0
  pics[4].frame_num = 3;
  pics[4].poc_lsb = 20;
  pics[4].ref_idc = 0;
  pics[4].b_slice = true;
  pics[4].num_refs = 3;
  pics[4].num_refs_l1 = 3;
  pics[4].pcm_rows = 1;
  pics[4].seed = 25;

  pics[5].frame_num = 3;
  pics[5].poc_lsb = 24;
  pics[5].num_refs = 3;
  pics[5].pcm_rows = 2;
  pics[5].seed = 26;
  return stream(o, pics);
}

// A frame_num gap, then a picture whose MMCO 5 empties the DPB, gap frames included
std::vector<uint8_t> gap_mmco5_stream() {
  SeqOptions o;
  o.gaps_allowed = true;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  std::vector<Picture> pics(6);
  pics[0].idr = true;
  pics[0].seed = 41;

  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].pcm_rows = 2;
  pics[1].seed = 42;

  pics[2].frame_num = 2;
  pics[2].poc_lsb = 4;
  pics[2].num_refs = 2;
  pics[2].pcm_rows = 2;
  pics[2].seed = 43;

  // frame_num 3 and 4 are missing; list 0 names frame 2, MMCO 5 then drops every reference
  pics[3].frame_num = 5;
  pics[3].poc_lsb = 10;
  pics[3].num_refs = 1;
  pics[3].mods = {{0, 2}};
  pics[3].pcm_rows = 3;
  pics[3].seed = 44;
  pics[3].mmcos = {{5, 0, 0}};

  // After MMCO 5 the only reference is the picture above, now frame_num 0 and POC 0
  pics[4].frame_num = 1;
  pics[4].poc_lsb = 2;
  pics[4].num_refs = 1;
  pics[4].pcm_rows = 1;
  pics[4].seed = 45;

  pics[5].frame_num = 2;
  pics[5].poc_lsb = 4;
  pics[5].num_refs = 2;
  pics[5].pcm_rows = 1;
  pics[5].seed = 46;
  return stream(o, pics);
}

// A frame_num gap, then a picture whose MMCO 1 and 2 unmark every reference, gap frames and a
// long-term frame included
std::vector<uint8_t> gap_mmco12_stream() {
  SeqOptions o;
  o.gaps_allowed = true;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  std::vector<Picture> pics(7);
  pics[0].idr = true;
  pics[0].seed = 71;

  // Long-term index 0
  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].pcm_rows = 2;
  pics[1].seed = 72;
  pics[1].mmcos = {{4, 1, 0}, {6, 0, 0}};

  pics[2].frame_num = 2;
  pics[2].poc_lsb = 4;
  pics[2].num_refs = 2;
  pics[2].pcm_rows = 2;
  pics[2].seed = 73;

  // frame_num 3 and 4 are missing; list 0 names the long-term frame, then MMCO 1 unmarks both
  // gap frames and MMCO 2 the long-term frame
  pics[3].frame_num = 5;
  pics[3].poc_lsb = 10;
  pics[3].num_refs = 1;
  pics[3].mods = {{2, 0}};
  pics[3].pcm_rows = 3;
  pics[3].seed = 74;
  pics[3].mmcos = {{1, 0, 0}, {1, 1, 0}, {2, 0, 0}};

  // Non-reference pictures run no sliding window, so the gap frame and the long-term frame would
  // still be found below had they not been unmarked
  pics[4].frame_num = 6;
  pics[4].poc_lsb = 12;
  pics[4].ref_idc = 0;
  pics[4].num_refs = 1;
  pics[4].pcm_rows = 1;
  pics[4].seed = 75;

  // Names frame_num 4, a gap frame, so the entry must be substituted
  pics[5].frame_num = 6;
  pics[5].poc_lsb = 14;
  pics[5].ref_idc = 0;
  pics[5].num_refs = 1;
  pics[5].mods = {{0, 1}};
  pics[5].pcm_rows = 1;
  pics[5].seed = 76;

  // Names long-term picture 0, so the entry must be substituted
  pics[6].frame_num = 6;
  pics[6].poc_lsb = 16;
  pics[6].ref_idc = 0;
  pics[6].num_refs = 1;
  pics[6].mods = {{2, 0}};
  pics[6].pcm_rows = 1;
  pics[6].seed = 77;
  return stream(o, pics);
}

// References that are not in the DPB: list entries beyond the pictures held, MMCO 1 on a picture
// number that is not there, and MMCO 3 with a long-term index beyond MaxLongTermFrameIdx
std::vector<uint8_t> bad_ref_stream() {
  SeqOptions o;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 2;
  std::vector<Picture> pics(6);
  pics[0].idr = true;
  pics[0].seed = 51;

  // Three entries with one picture in the DPB
  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].num_refs = 3;
  pics[1].pcm_rows = 2;
  pics[1].seed = 52;

  // picNumX = 2 - 6 is not in the DPB
  pics[2].frame_num = 2;
  pics[2].poc_lsb = 4;
  pics[2].num_refs = 2;
  pics[2].pcm_rows = 2;
  pics[2].seed = 53;
  pics[2].mmcos = {{1, 5, 0}};

  // MaxLongTermFrameIdx becomes 0, then frame 2 is given index 1
  pics[3].frame_num = 3;
  pics[3].poc_lsb = 6;
  pics[3].num_refs = 2;
  pics[3].pcm_rows = 1;
  pics[3].seed = 54;
  pics[3].mmcos = {{4, 1, 0}, {3, 0, 1}};

  pics[4].frame_num = 4;
  pics[4].poc_lsb = 8;
  pics[4].num_refs = 2;
  pics[4].pcm_rows = 2;
  pics[4].seed = 55;

  pics[5].frame_num = 5;
  pics[5].poc_lsb = 10;
  pics[5].num_refs = 2;
  pics[5].pcm_rows = 1;
  pics[5].seed = 56;
  return stream(o, pics);
}

// One reference frame and a frame_num gap: the last non-existing frame holds the slot of the
// picture it stands for, which must not be reused while that frame is a reference
std::vector<uint8_t> gap_one_ref_stream() {
  SeqOptions o;
  o.gaps_allowed = true;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  std::vector<Picture> pics(5);
  pics[0].idr = true;
  pics[0].seed = 61;

  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].pcm_rows = 2;
  pics[1].seed = 62;

  // frame_num 2 and 3 are missing
  pics[2].frame_num = 4;
  pics[2].poc_lsb = 8;
  pics[2].pcm_rows = 3;
  pics[2].seed = 63;

  pics[3].frame_num = 5;
  pics[3].poc_lsb = 10;
  pics[3].pcm_rows = 1;
  pics[3].seed = 64;

  pics[4].frame_num = 6;
  pics[4].poc_lsb = 12;
  pics[4].pcm_rows = 2;
  pics[4].seed = 65;
  return stream(o, pics);
}

// One reference frame, a frame_num gap, then three non-reference pictures that predict from the gap
// frame, so that its slot stays a reference while slots output longer ago are free
std::vector<uint8_t> gap_nonref_stream() {
  SeqOptions o;
  o.gaps_allowed = true;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  std::vector<Picture> pics(6);
  pics[0].idr = true;
  pics[0].seed = 81;

  pics[1].frame_num = 1;
  pics[1].poc_lsb = 2;
  pics[1].pcm_rows = 2;
  pics[1].seed = 82;

  // frame_num 2 is missing
  for (unsigned i = 2; i < 5; i++) {
    pics[i].frame_num = 3;
    pics[i].poc_lsb = 2 * i + 2;
    pics[i].ref_idc = 0;
    pics[i].pcm_rows = 1;
    pics[i].seed = 81 + i;
  }

  pics[5].frame_num = 3;
  pics[5].poc_lsb = 12;
  pics[5].pcm_rows = 2;
  pics[5].seed = 86;
  return stream(o, pics);
}

// B fields between and after P field pairs, lists ordered by POC with alternating parity
std::vector<uint8_t> b_field_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 3;
  o.max_num_reorder_frames = 1;
  // frame_num, POC of the top field, B fields, reference
  const struct {
    unsigned frame_num;
    unsigned poc;
    bool b;
  } frames[6] = {{0, 0, false}, {1, 8, false}, {2, 4, true}, {2, 16, false}, {3, 12, true}, {3, 20, true}};
  std::vector<Picture> pics;
  for (unsigned f = 0; f < 6; f++)
    for (unsigned parity = 0; parity < 2; parity++) {
      Picture p;
      p.field = true;
      p.bottom = parity == 1;
      p.frame_num = frames[f].frame_num;
      p.poc_lsb = frames[f].poc + parity;
      p.b_slice = frames[f].b;
      p.ref_idc = frames[f].b ? 0 : 2;
      p.num_refs = frames[f].b ? 4 : (f == 0 ? 1 : (f == 1 && parity == 0 ? 2 : 3));
      p.num_refs_l1 = frames[f].b ? 3 : 1;
      p.pcm_rows = 1;
      p.seed = 61 + f * 2 + parity;
      pics.push_back(p);
    }
  pics[0].idr = true;
  return stream(o, pics);
}

// Field pictures: an IDR top field, P fields whose lists alternate parity and are modified, a non-reference pair
std::vector<uint8_t> field_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 3;
  std::vector<Picture> pics(10);
  const unsigned refs[10] = {1, 1, 2, 3, 4, 3, 4, 3, 2, 2};
  for (unsigned i = 0; i < 10; i++) {
    Picture& p = pics[i];
    p.field = true;
    p.bottom = (i & 1) != 0;
    p.frame_num = i / 2;
    p.poc_lsb = (i / 2) * 4 + (i & 1);
    p.num_refs = refs[i];
    p.pcm_rows = 1 + i % 2;
    p.seed = 51 + i;
    if (i >= 8) p.ref_idc = 0;
  }
  pics[0].idr = true;

  // Field picture numbers: the current frame's top field and frame 1's top field first, then frame 2's bottom field
  pics[5].mods = {{0, 0}, {0, 1}};
  pics[6].mods = {{0, 2}};
  return stream(o, pics);
}

// Field reference marking: MMCO 4, 3 and 6 on single fields, long-term fields in the lists
std::vector<uint8_t> field_marking_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 4;
  o.max_dec_frame_buffering = 4;
  const unsigned refs[10] = {1, 1, 2, 3, 4, 5, 4, 5, 6, 5};
  std::vector<Picture> pics(10);
  for (unsigned i = 0; i < 10; i++) {
    Picture& p = pics[i];
    p.field = true;
    p.bottom = (i & 1) != 0;
    p.frame_num = i / 2;
    p.poc_lsb = (i / 2) * 4 + (i & 1);
    p.num_refs = refs[i];
    p.pcm_rows = 1;
    p.seed = 71 + i;
  }
  pics[0].idr = true;

  // Bottom field of frame 1: both fields of frame 0 become long-term index 0
  pics[3].mmcos = {{4, 2, 0}, {3, 2, 0}, {3, 1, 0}};
  // Both fields of frame 2 become long-term index 1
  pics[4].mmcos = {{6, 0, 1}};
  pics[5].mmcos = {{6, 0, 1}};
  return stream(o, pics);
}

// Samples of an I_PCM macroblock, different for every picture seed
unsigned pcm_sample(unsigned seed, unsigned x, unsigned y, unsigned i) {
  unsigned sx = i < 256 ? i % 16 : (i - 256) % 64 % 8;
  unsigned sy = i < 256 ? i / 16 : (i - 256) % 64 / 8;
  return 20 + (seed * 37 + x * 29 + y * 53 + sx * 5 + sy * 3 + (i >= 256 ? 90 : 0)) % 200;
}

// PAFF with both parities first: a bottom-first IDR pair, frame pictures between field pairs of
// either order, the loop filter on, and a non-reference frame at the end
std::vector<uint8_t> paff_mixed_stream() {
  SeqOptions o;
  o.fields = true;
  o.deblock = true;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  // frame_num, structure, references of the frame or of each field, nal_ref_idc. The sliding window
  // runs after the first field of a pair, so its second field may lose a frame.
  const struct {
    unsigned frame_num;
    unsigned kind;  // 0 frame, 1 top first pair, 2 bottom first pair
    unsigned refs[2];
    unsigned ref_idc;
  } frames[6] = {{0, 2, {1, 1}, 2}, {1, 0, {1, 0}, 2}, {2, 1, {4, 5}, 2},
                 {3, 0, {3, 0}, 2}, {4, 2, {6, 5}, 2}, {5, 0, {3, 0}, 0}};
  std::vector<Picture> pics;
  for (unsigned f = 0; f < 6; f++) {
    if (frames[f].kind == 0) {
      Picture p;
      p.frame_num = frames[f].frame_num;
      p.poc_lsb = 4 * f;
      p.num_refs = frames[f].refs[0];
      p.ref_idc = frames[f].ref_idc;
      p.pcm_rows = 2;
      p.seed = 81 + 2 * f;
      pics.push_back(p);
      continue;
    }
    for (unsigned k = 0; k < 2; k++) {
      Picture p;
      p.field = true;
      p.bottom = (frames[f].kind == 2) == (k == 0);
      p.frame_num = frames[f].frame_num;
      p.poc_lsb = 4 * f + (p.bottom ? 1 : 0);
      p.num_refs = frames[f].refs[k];
      p.ref_idc = frames[f].ref_idc;
      p.pcm_rows = 1 + k;
      p.seed = 81 + 2 * f + k;
      pics.push_back(p);
    }
  }
  pics[0].idr = true;
  return stream(o, pics);
}

// MMCO 5 in the top field of a pair: the second field then has frame_num 0, and POC restarts
std::vector<uint8_t> field_mmco5_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 2;
  const struct {
    unsigned frame_num;
    unsigned poc;
    unsigned refs;
  } fields[8] = {{0, 0, 1}, {0, 1, 1}, {1, 4, 2}, {1, 5, 3}, {2, 8, 4}, {0, 1, 1}, {1, 4, 2}, {1, 5, 3}};
  std::vector<Picture> pics(8);
  for (unsigned i = 0; i < 8; i++) {
    Picture& p = pics[i];
    p.field = true;
    p.bottom = (i & 1) != 0;
    p.frame_num = fields[i].frame_num;
    p.poc_lsb = fields[i].poc;
    p.num_refs = fields[i].refs;
    p.pcm_rows = 1 + (i & 1);
    p.seed = 101 + i;
  }
  pics[0].idr = true;
  pics[4].mmcos = {{5, 0, 0}};
  return stream(o, pics);
}

// MMCO 5 in a bottom field that follows a top field of the same frame_num. Such a field never
// completes a pair (H.264 3.30), so the top field stays unpaired, and the bottom field starts a
// frame of frame_num 0 that the next top field completes.
std::vector<uint8_t> field_mmco5_second_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 2;
  const struct {
    unsigned frame_num;
    unsigned poc;
    unsigned refs;
  } fields[9] = {{0, 0, 1}, {0, 1, 1}, {1, 4, 2}, {1, 5, 3}, {2, 8, 4}, {2, 9, 1}, {0, 2, 1}, {1, 8, 2}, {1, 9, 3}};
  std::vector<Picture> pics(9);
  for (unsigned i = 0; i < 9; i++) {
    Picture& p = pics[i];
    p.field = true;
    p.bottom = i < 6 ? (i & 1) != 0 : i == 8;
    p.frame_num = fields[i].frame_num;
    p.poc_lsb = fields[i].poc;
    p.num_refs = fields[i].refs;
    p.pcm_rows = 1 + (i & 1);
    p.seed = 181 + i;
  }
  pics[0].idr = true;
  pics[5].mmcos = {{5, 0, 0}};
  return stream(o, pics);
}

// B frame pictures of a PAFF stream whose co-located picture is a field pair (H.264 Table 8-8,
// field to frame): a bottom-first pair whose bottom field is nearer in order, then a top-first
// pair whose top field is nearer, each under spatial and temporal direct
std::vector<uint8_t> paff_frame_direct_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 2;
  o.max_num_reorder_frames = 1;
  // frame_num, kind (0 frame, 1 top first pair, 2 bottom first pair), POC of the first field
  // or frame, B picture, temporal direct, references per list
  const struct {
    unsigned frame_num;
    unsigned kind;
    unsigned poc;
    bool b;
    bool temporal;
    unsigned refs[2];
  } frames[7] = {{0, 1, 0, false, false, {1, 1}}, {1, 2, 8, false, false, {2, 3}},
                 {2, 0, 4, true, false, {2, 1}},  {2, 0, 6, true, true, {2, 1}},
                 {2, 1, 16, false, false, {2, 2}}, {3, 0, 12, true, true, {2, 1}},
                 {3, 0, 14, true, false, {2, 1}}};
  std::vector<Picture> pics;
  for (unsigned f = 0; f < 7; f++) {
    unsigned count = frames[f].kind == 0 ? 1 : 2;
    for (unsigned k = 0; k < count; k++) {
      Picture p;
      p.field = frames[f].kind != 0;
      p.bottom = p.field && (frames[f].kind == 2) == (k == 0);
      p.frame_num = frames[f].frame_num;
      p.poc_lsb = frames[f].poc + k;
      p.b_slice = frames[f].b;
      p.direct = frames[f].b;
      p.temporal = frames[f].temporal;
      p.ref_idc = frames[f].b ? 0 : 2;
      p.num_refs = frames[f].b ? frames[f].refs[0] : frames[f].refs[k];
      p.num_refs_l1 = frames[f].refs[1];
      p.pcm_rows = 1 + k;
      p.seed = 201 + 2 * f + k;
      pics.push_back(p);
    }
  }
  pics[0].idr = true;
  return stream(o, pics);
}

// A first field without its second field: the bottom field of frame 1 is left out, so the top
// field of frame 1 stays unpaired while later fields still predict from it
std::vector<uint8_t> unpaired_field_stream() {
  SeqOptions o;
  o.fields = true;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 3;
  const unsigned order[9] = {0, 1, 2, 4, 5, 6, 7, 8, 9};
  const unsigned refs[9] = {1, 1, 2, 3, 2, 3, 3, 2, 2};
  std::vector<Picture> pics(9);
  for (unsigned k = 0; k < 9; k++) {
    unsigned i = order[k];
    Picture& p = pics[k];
    p.field = true;
    p.bottom = (i & 1) != 0;
    p.frame_num = i / 2;
    p.poc_lsb = (i / 2) * 4 + (i & 1);
    p.num_refs = refs[k];
    p.pcm_rows = 1 + i % 2;
    p.seed = 141 + i;
    if (i >= 8) p.ref_idc = 0;
  }
  pics[0].idr = true;

  // The bottom field of frame 2 names the top fields of frames 2 and 1, and the top field of
  // frame 3 starts with the bottom field of frame 2
  pics[4].mods = {{0, 0}, {0, 1}};
  pics[5].mods = {{0, 2}};
  return stream(o, pics);
}

// Field pictures with a vertical vector of -2,040 quarter field samples, past the top of the
// picture, in both parities and in a bottom field that predicts from its own top field
std::vector<uint8_t> field_far_stream() {
  SeqOptions o;
  o.fields = true;
  o.level = 40;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  const int far[6] = {0, -2040, -2040, 2000, -1999, -2048};
  std::vector<Picture> pics(6);
  for (unsigned i = 0; i < 6; i++) {
    Picture& p = pics[i];
    p.field = true;
    p.bottom = (i & 1) != 0;
    p.frame_num = i / 2;
    p.poc_lsb = (i / 2) * 4 + (i & 1);
    p.pcm_rows = 1 + i % 2;
    p.seed = 161 + i;
    p.far_mv_y = far[i];
  }
  pics[0].idr = true;
  return stream(o, pics);
}

// One pair of an MBAFF frame written by the model's writer
struct PairPlan {
  bool field = false;
  bool inter = false;
  int ref[2] = {0, 0};          // top and bottom macroblock
  int mv[2][2] = {{0, 0}, {0, 0}};  // [macroblock][component], quarter samples in the macroblock's own units
};

// Far vectors, in quarter samples, for the inter pairs
const int kFarVectors[6][2] = {{-8000, -2040}, {7000, 2000}, {-300, 2047}, {6500, -2048}, {0, -1500}, {-6000, 1024}};

// Small vectors, in quarter samples, for the weighted pairs
const int kNearVectors[6][2] = {{12, -6}, {-20, 10}, {5, 3}, {-7, -9}, {30, 14}, {-2, 22}};

// Pairs of a picture: I_PCM everywhere, inter pairs at even pair columns and rows, field and frame in turn
std::vector<PairPlan> far_vector_pairs(unsigned width, unsigned pair_rows, unsigned seed, unsigned refs, bool inter,
                                       const int (*vectors)[2] = kFarVectors) {
  std::vector<PairPlan> pairs(width * pair_rows);
  unsigned count = 0;
  for (unsigned i = 0; i < pairs.size(); i++) {
    PairPlan& pair = pairs[i];
    unsigned x = i % width;
    unsigned y = i / width;
    pair.field = (x + y + seed) % 2 == 0;
    pair.inter = inter && x % 2 == 0 && y % 2 == 0;
    if (!pair.inter) continue;
    pair.field = (count + seed) % 2 == 0;
    unsigned field_refs = refs * (pair.field ? 2 : 1);
    for (unsigned b = 0; b < 2; b++) {
      pair.ref[b] = int((count + b + seed) % field_refs);
      const int* v = vectors[(count * 2 + b + seed) % 6];
      pair.mv[b][0] = v[0];
      pair.mv[b][1] = pair.field ? v[1] : v[1] / 2;
    }
    count++;
  }
  return pairs;
}

// CAVLC slice of an MBAFF frame from a pair plan. Every inter pair is surrounded by I_PCM pairs,
// so each motion vector predictor is zero, except that a bottom frame macroblock with the
// reference of its top macroblock takes the top macroblock's vector.
std::vector<uint8_t> mbaff_slice(const Picture& p, const std::vector<PairPlan>& pairs, bool weighted = false) {
  BitWriter w;
  w.ue(0);
  w.ue(p.idr ? 7 : (p.b_slice ? 6 : 5));
  w.ue(0);
  w.u(4, p.frame_num);
  w.u(1, 0);  // field_pic_flag
  if (p.idr) w.ue(0);
  w.u(8, p.poc_lsb);
  if (p.b_slice) w.u(1, p.temporal ? 0 : 1);
  if (!p.idr) {
    w.u(1, 1);
    w.ue(p.num_refs - 1);
    if (p.b_slice) w.ue(p.num_refs_l1 - 1);
    w.u(1, 0);
    if (p.b_slice) w.u(1, 0);
  }

  // Explicit weights that differ per entry, so that a field macroblock shows which entry it used
  if (weighted && !p.idr) {
    w.ue(5);
    w.ue(4);
    for (unsigned i = 0; i < p.num_refs; i++) {
      w.u(1, 1);
      w.se(24 + 20 * int(i) - int(p.seed % 7));
      w.se(-10 + 15 * int(i));
      w.u(1, 1);
      w.se(12 - 5 * int(i));
      w.se(6 * int(i) - 4);
      w.se(20 + 3 * int(i));
      w.se(-8 * int(i));
    }
  }
  if (p.ref_idc) {
    w.u(1, 0);
    if (p.idr) w.u(1, 0);
  }
  w.se(0);
  w.ue(0);  // loop filter on
  w.se(0);
  w.se(0);
  for (unsigned i = 0; i < pairs.size(); i++) {
    const PairPlan& pair = pairs[i];
    unsigned x = i % kWidthMbs;
    unsigned y = i / kWidthMbs;
    for (unsigned b = 0; b < 2; b++) {
      if (!p.idr) w.ue(0);  // mb_skip_run
      if (b == 0) w.u(1, pair.field);
      if (!pair.inter) {
        w.ue(p.idr ? 25 : (p.b_slice ? 48 : 30));
        while (!w.aligned()) w.bit(0);
        for (unsigned s = 0; s < 384; s++) w.u(8, pcm_sample(p.seed, x, 2 * y + b, s));
        continue;
      }
      if (p.b_slice) {
        w.ue(0);  // B_Direct_16x16
        w.ue(0);  // coded_block_pattern 0
        continue;
      }
      w.ue(0);  // P_L0_16x16
      unsigned range = p.num_refs * (pair.field ? 2 : 1) - 1;
      if (range == 1) w.u(1, pair.ref[b] ? 0 : 1);
      if (range > 1) w.ue(unsigned(pair.ref[b]));
      int predictor[2] = {0, 0};
      if (b == 1 && !pair.field && pair.ref[1] == pair.ref[0]) {
        predictor[0] = pair.mv[0][0];
        predictor[1] = pair.mv[0][1];
      }
      w.se(pair.mv[b][0] - predictor[0]);
      w.se(pair.mv[b][1] - predictor[1]);
      w.ue(0);  // coded_block_pattern 0
    }
  }
  w.trailing();
  return w.bytes;
}

// Constrained intra prediction in an MBAFF P frame: Intra16x16 DC field pairs beside frame pairs
// that hold one inter and one I_PCM macroblock. A field macroblock takes the left samples of its
// upper chroma block row from the top macroblock and those of its lower row from the bottom one,
// so chroma DC predicts the two rows from different sides (H.264 8.3.4.1 to 8.3.4.3).
std::vector<uint8_t> mbaff_constrained_dc_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));

  // The PPS of pps() with constrained_intra_pred_flag set
  BitWriter w_pps;
  w_pps.ue(0);
  w_pps.ue(0);
  w_pps.u(1, 0);
  w_pps.u(1, 0);
  w_pps.ue(0);
  w_pps.ue(0);
  w_pps.ue(0);
  w_pps.u(1, 0);
  w_pps.u(2, 0);
  w_pps.se(0);
  w_pps.se(0);
  w_pps.se(0);
  w_pps.u(1, 1);
  w_pps.u(1, 1);  // constrained_intra_pred_flag
  w_pps.u(1, 0);
  w_pps.trailing();
  put_nal(out, 3, 8, w_pps.bytes);

  // Kinds of macroblock in the P frame
  enum Kind { PCM, INTER, DC };
  unsigned rows = picture_rows(o);
  for (unsigned f = 0; f < 3; f++) {
    BitWriter w;
    bool idr = f == 0;
    w.ue(0);
    w.ue(idr ? 7 : 5);
    w.ue(0);
    w.u(4, f);
    w.u(1, 0);  // field_pic_flag
    if (idr) w.ue(0);
    w.u(8, 4 * f);
    if (!idr) {
      w.u(1, 1);
      w.ue(0);  // one reference
      w.u(1, 0);
    }
    w.u(1, 0);
    if (idr) w.u(1, 0);
    w.se(0);
    w.ue(0);  // loop filter on
    w.se(0);
    w.se(0);
    for (unsigned pair = 0; pair < kWidthMbs * rows; pair++) {
      unsigned x = pair % kWidthMbs;
      unsigned y = pair / kWidthMbs;
      bool field = (x + y + f) % 2 == 0;
      Kind kinds[2] = {PCM, PCM};

      // Intra16x16 DC field pairs on odd pair rows, each beside a frame pair with an inter top and
      // an I_PCM bottom macroblock, or the other way round. The pairs above are I_PCM, so nC of
      // the DC blocks is at least 8.
      bool target = !idr && y % 2 == 1 && x % 4 == 2;
      bool beside = !idr && y % 2 == 1 && x % 4 == 1;
      if (target) {
        field = true;
        kinds[0] = DC;
        kinds[1] = DC;
      }
      if (beside) {
        field = false;
        kinds[(y + f) % 2] = INTER;
      }
      for (unsigned b = 0; b < 2; b++) {
        if (!idr) w.ue(0);  // mb_skip_run
        if (b == 0) w.u(1, field);
        if (kinds[b] == PCM) {
          w.ue(idr ? 25 : 30);
          while (!w.aligned()) w.bit(0);
          for (unsigned k = 0; k < 384; k++) w.u(8, pcm_sample(231 + f, x, 2 * y + b, k));
        } else if (kinds[b] == INTER) {
          w.ue(0);  // P_L0_16x16 with a zero vector; every predictor is zero beside I_PCM
          w.se(0);
          w.se(0);
          w.ue(0);  // coded_block_pattern 0
        } else {
          w.ue(5 + 3);  // I_16x16_2_0_0
          w.ue(0);      // intra_chroma_pred_mode DC
          w.se(0);      // mb_qp_delta
          w.u(6, 3);    // Intra16x16DCLevel without coefficients, nC of 8 or more
        }
      }
    }
    w.trailing();
    put_nal(out, 2, idr ? 5 : 1, w.bytes);
  }
  return out;
}

// MBAFF frames with field and frame pairs at every picture edge and vectors far outside the picture
std::vector<uint8_t> mbaff_far_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.level = 40;
  o.max_num_ref_frames = 2;
  o.max_dec_frame_buffering = 2;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps());
  for (unsigned f = 0; f < 4; f++) {
    Picture p;
    p.idr = f == 0;
    p.frame_num = f;
    p.poc_lsb = 4 * f;
    p.num_refs = f < 2 ? 1 : 2;
    p.seed = 121 + f;
    put_nal(out, 2, p.idr ? 5 : 1, mbaff_slice(p, far_vector_pairs(kWidthMbs, picture_rows(o), f, p.num_refs, f > 0)));
  }
  return out;
}

// Picture parameter set with explicit weights for P slices
std::vector<uint8_t> pps_weighted() {
  BitWriter w;
  w.ue(0);
  w.ue(0);
  w.u(1, 0);
  w.u(1, 0);
  w.ue(0);
  w.ue(0);
  w.ue(0);
  w.u(1, 1);  // weighted_pred_flag
  w.u(2, 0);
  w.se(0);
  w.se(0);
  w.se(0);
  w.u(1, 1);
  w.u(1, 0);
  w.u(1, 0);
  w.trailing();
  return w.bytes;
}

// MBAFF frames with explicit weights: a field macroblock weights with entry ref_idx / 2
std::vector<uint8_t> mbaff_weighted_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps_weighted());
  for (unsigned f = 0; f < 5; f++) {
    Picture p;
    p.idr = f == 0;
    p.frame_num = f;
    p.poc_lsb = 4 * f;
    p.num_refs = std::min(f, 3u);
    p.seed = 161 + f;
    std::vector<PairPlan> pairs = far_vector_pairs(kWidthMbs, picture_rows(o), f, p.num_refs, f > 0, kNearVectors);
    put_nal(out, 2, p.idr ? 5 : 1, mbaff_slice(p, pairs, true));
  }
  return out;
}

// CABAC I slice of an MBAFF frame: pairs of both kinds of I_PCM and Intra16x16 DC macroblocks
// without residual. first_pair and end_pair count pairs.
std::vector<uint8_t> mbaff_cabac_intra_slice(bool idr, unsigned frame_num, unsigned poc_lsb, unsigned first_pair,
                                             unsigned end_pair, unsigned seed) {
  BitWriter w;
  w.ue(first_pair);
  w.ue(7);
  w.ue(0);
  w.u(4, frame_num);
  w.u(1, 0);  // field_pic_flag
  if (idr) w.ue(0);
  w.u(8, poc_lsb);
  if (idr) {
    w.u(1, 0);
    w.u(1, 0);
  } else {
    w.u(1, 0);
  }
  w.se(0);
  w.ue(0);
  w.se(0);
  w.se(0);
  while (!w.aligned()) w.bit(1);
  ntv::CabacEngine contexts;
  contexts.init_contexts(2, 0, 26);
  ntv::CabacEncoder enc([&w](unsigned bit) { w.bit(bit); });
  enc.load_contexts(contexts);
  enc.start();

  // Per pair: field flag; per macroblock: 1 for I_PCM
  unsigned pairs = kWidthMbs * 5;
  std::vector<int> field(pairs, -1);
  std::vector<int> pcm(2 * pairs, 0);
  auto available = [&](int pair) { return pair >= int(first_pair) && field[unsigned(pair)] >= 0; };
  for (unsigned pair = first_pair; pair < end_pair; pair++) {
    unsigned x = pair % kWidthMbs;
    unsigned y = pair / kWidthMbs;
    int left = x > 0 && available(int(pair) - 1) ? int(pair) - 1 : -1;
    int up = y > 0 && available(int(pair - kWidthMbs)) ? int(pair - kWidthMbs) : -1;
    bool is_field = (x * 3 + y + seed) % 4 < 2;
    enc.decision(70 + unsigned(left >= 0 && field[unsigned(left)] == 1) + unsigned(up >= 0 && field[unsigned(up)] == 1),
                 is_field);
    field[pair] = is_field;
    for (unsigned b = 0; b < 2; b++) {
      unsigned mb = 2 * pair + b;
      bool is_pcm = (x + 2 * y + b + seed) % 3 == 0;

      // Macroblocks A and B of Table 6-4 for the locations (-1, 0) and (0, -1)
      int a = -1;
      if (left >= 0)
        a = 2 * left + (b == 1 && field[unsigned(left)] == int(is_field) ? 1 : 0);
      int above = -1;
      if (b == 1 && !is_field)
        above = int(mb) - 1;
      else if (up >= 0)
        above = 2 * up + (b == 0 && is_field && field[unsigned(up)] == 1 ? 0 : 1);

      enc.decision(3 + unsigned(a >= 0) + unsigned(above >= 0), 1);
      if (is_pcm) {
        enc.terminate(1);
        while (!w.aligned()) w.bit(0);
        for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(seed, x, 2 * y + b, i));
        enc.start();
      } else {
        enc.terminate(0);
        enc.decision(3 + 3, 0);
        enc.decision(3 + 4, 0);
        enc.decision(3 + 6, 1);
        enc.decision(3 + 7, 0);
        enc.decision(64, 0);
        enc.decision(60, 0);
        unsigned cond_a = a < 0 ? 1 : unsigned(pcm[unsigned(a)]);
        unsigned cond_b = above < 0 ? 1 : unsigned(pcm[unsigned(above)]);
        enc.decision(85 + cond_a + 2 * cond_b, 0);
      }
      pcm[mb] = is_pcm;
      if (b == 1) enc.terminate(pair + 1 == end_pair ? 1 : 0);
    }
  }
  while (!w.aligned()) w.bit(0);
  return w.bytes;
}

// Pairs of a B picture: B_Direct_16x16 pairs of both kinds around a few I_PCM pairs
std::vector<PairPlan> direct_pairs(unsigned width, unsigned pair_rows, unsigned seed) {
  std::vector<PairPlan> pairs(width * pair_rows);
  for (unsigned i = 0; i < pairs.size(); i++) {
    unsigned x = i % width;
    unsigned y = i / width;
    pairs[i].inter = (x + 2 * y + seed) % 5 != 0;
    pairs[i].field = (x + y + seed) % 3 != 0;
  }
  return pairs;
}

// Direct prediction across structures: B MBAFF frames whose co-located picture is a field pair, and
// B field pairs whose co-located picture is an MBAFF frame, in spatial and temporal direct
std::vector<uint8_t> paff_mbaff_direct_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.level = 40;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 4;
  o.max_num_reorder_frames = 3;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps());
  unsigned rows = picture_rows(o);

  // I frame, P field pair, P frame
  Picture p0;
  p0.idr = true;
  p0.seed = 181;
  put_nal(out, 2, 5, mbaff_slice(p0, far_vector_pairs(kWidthMbs, rows, 0, 1, false)));
  for (unsigned k = 0; k < 2; k++) {
    Picture p;
    p.field = true;
    p.bottom = k == 1;
    p.frame_num = 1;
    p.poc_lsb = 16 + k;
    p.num_refs = 2 + k;
    p.pcm_rows = 1;
    p.seed = 182 + k;
    put_nal(out, 2, 1, slice(o, p));
  }
  Picture p2;
  p2.frame_num = 2;
  p2.poc_lsb = 32;
  p2.num_refs = 2;
  p2.seed = 184;
  put_nal(out, 2, 1, mbaff_slice(p2, far_vector_pairs(kWidthMbs, rows, 2, 2, true, kNearVectors)));

  // Non-reference B frames before the field pair, spatial then temporal
  for (unsigned k = 0; k < 2; k++) {
    Picture b;
    b.b_slice = true;
    b.temporal = k == 1;
    b.ref_idc = 0;
    b.frame_num = 3;
    b.poc_lsb = 8 + 2 * k;
    b.num_refs = 2;
    b.num_refs_l1 = 2;
    b.seed = 185 + k;
    put_nal(out, 0, 1, mbaff_slice(b, direct_pairs(kWidthMbs, rows, k)));
  }

  // Non-reference B field pairs before the P frame, spatial and temporal
  for (unsigned k = 0; k < 4; k++) {
    Picture b;
    b.field = true;
    b.bottom = (k & 1) != 0;
    b.b_slice = true;
    b.direct = true;
    b.temporal = k >= 2;
    b.ref_idc = 0;
    b.frame_num = 3;
    b.poc_lsb = (k < 2 ? 24 : 28) + (k & 1);
    b.num_refs = 6;
    b.num_refs_l1 = 2;
    b.pcm_rows = 1;
    b.seed = 187 + k;
    put_nal(out, 0, 1, slice(o, b));
  }
  return out;
}

// I_PCM inside CABAC MBAFF slices, two slices in the second picture with a boundary inside a pair row
std::vector<uint8_t> mbaff_cabac_pcm_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps(true));
  unsigned pairs = kWidthMbs * picture_rows(o);
  put_nal(out, 3, 5, mbaff_cabac_intra_slice(true, 0, 0, 0, pairs, 1));
  put_nal(out, 2, 1, mbaff_cabac_intra_slice(false, 1, 4, 0, 27, 2));
  put_nal(out, 2, 1, mbaff_cabac_intra_slice(false, 1, 4, 27, pairs, 2));
  return out;
}

// MBAFF frames and field pairs in one stream, each referencing the other kind
std::vector<uint8_t> paff_mbaff_stream() {
  SeqOptions o;
  o.fields = true;
  o.mbaff = true;
  o.level = 40;
  o.max_num_ref_frames = 3;
  o.max_dec_frame_buffering = 3;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps());
  auto frame = [&](unsigned f, unsigned refs) {
    Picture p;
    p.idr = f == 0;
    p.frame_num = f;
    p.poc_lsb = 4 * f;
    p.num_refs = refs;
    p.seed = 141 + f;
    put_nal(out, 2, p.idr ? 5 : 1, mbaff_slice(p, far_vector_pairs(kWidthMbs, picture_rows(o), f, refs, f > 0)));
  };
  auto pair = [&](unsigned f, bool bottom_first, unsigned refs) {
    for (unsigned k = 0; k < 2; k++) {
      Picture p;
      p.field = true;
      p.bottom = bottom_first == (k == 0);
      p.frame_num = f;
      p.poc_lsb = 4 * f + (p.bottom ? 1 : 0);
      p.num_refs = refs + k;
      p.pcm_rows = 1;
      p.seed = 141 + 2 * f + k;
      put_nal(out, 2, 1, slice(o, p));
    }
  };
  frame(0, 1);
  pair(1, false, 2);
  frame(2, 2);
  pair(3, true, 4);
  frame(4, 3);
  return out;
}

// CABAC I slice of I_PCM and Intra16x16 DC macroblocks without residual
std::vector<uint8_t> cabac_intra_slice(bool idr, unsigned frame_num, unsigned poc_lsb, unsigned first_mb,
                                       unsigned end_mb, unsigned seed) {
  BitWriter w;
  w.ue(first_mb);
  w.ue(7);
  w.ue(0);
  w.u(4, frame_num);
  if (idr) w.ue(0);
  w.u(8, poc_lsb);
  if (idr) {
    w.u(1, 0);
    w.u(1, 0);
  } else {
    w.u(1, 0);
  }
  w.se(0);
  w.ue(0);
  w.se(0);
  w.se(0);

  // cabac_alignment_one_bit
  while (!w.aligned()) w.bit(1);
  ntv::CabacEngine contexts;
  contexts.init_contexts(2, 0, 26);
  ntv::CabacEncoder enc([&w](unsigned bit) { w.bit(bit); });
  enc.load_contexts(contexts);
  enc.start();

  std::vector<int> kind(kWidthMbs * kHeightMbs, -1);  // 0 Intra16x16, 1 I_PCM
  for (unsigned mb = first_mb; mb < end_mb; mb++) {
    unsigned x = mb % kWidthMbs;
    unsigned y = mb / kWidthMbs;
    bool pcm = (x + 2 * y + seed) % 3 == 0;
    bool left = x > 0 && mb - 1 >= first_mb;
    bool top = y > 0 && mb - kWidthMbs >= first_mb;

    // mb_type prefix: neighbors that are not I_NxN count
    enc.decision(3 + unsigned(left) + unsigned(top), 1);
    if (pcm) {
      enc.terminate(1);
      while (!w.aligned()) w.bit(0);
      for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(seed, x, y, i));
      enc.start();
    } else {
      enc.terminate(0);
      enc.decision(3 + 3, 0);  // no luma coefficients
      enc.decision(3 + 4, 0);  // no chroma coefficients
      enc.decision(3 + 6, 1);  // prediction mode 2, DC
      enc.decision(3 + 7, 0);
      enc.decision(64, 0);     // intra_chroma_pred_mode DC
      enc.decision(60, 0);     // mb_qp_delta 0

      // coded_block_flag of the DC block: 1 for a missing neighbor or an I_PCM one
      unsigned a = left ? unsigned(kind[mb - 1] == 1) : 1;
      unsigned b = top ? unsigned(kind[mb - kWidthMbs] == 1) : 1;
      enc.decision(85 + a + 2 * b, 0);
    }
    kind[mb] = pcm ? 1 : 0;
    enc.terminate(mb + 1 == end_mb ? 1 : 0);
  }

  // The flush wrote the stop bit
  while (!w.aligned()) w.bit(0);
  return w.bytes;
}

// I_PCM inside CABAC slices, with the engine restarted after each I_PCM macroblock
std::vector<uint8_t> cabac_pcm_stream() {
  SeqOptions o;
  o.max_num_ref_frames = 1;
  o.max_dec_frame_buffering = 1;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps(o));
  put_nal(out, 3, 8, pps(true));
  unsigned mbs = kWidthMbs * kHeightMbs;
  put_nal(out, 3, 5, cabac_intra_slice(true, 0, 0, 0, mbs, 1));
  put_nal(out, 2, 1, cabac_intra_slice(false, 1, 2, 0, 40, 2));
  put_nal(out, 2, 1, cabac_intra_slice(false, 1, 2, 40, mbs, 2));
  return out;
}

// residual_block_cavlc for levels in scan order, 9.2 in reverse
void write_residual(BitWriter& w, const int* levels, unsigned max_coeff, int nc) {
  int nonzero[16];
  unsigned positions[16];
  unsigned total = 0;
  for (unsigned i = 0; i < max_coeff; i++)
    if (levels[i] != 0) {
      nonzero[total] = levels[i];
      positions[total] = i;
      total++;
    }

  // Trailing ones, counted from the highest frequency
  unsigned trailing = 0;
  for (int i = int(total) - 1; i >= 0 && trailing < 3; i--) {
    if (nonzero[i] != 1 && nonzero[i] != -1) break;
    trailing++;
  }
  const ntv::Code* table;
  if (nc == -1)
    table = ntv::kCoeffTokenChromaDc;
  else
    table = ntv::kCoeffToken[nc < 2 ? 0 : (nc < 4 ? 1 : (nc < 8 ? 2 : 3))];
  const ntv::Code& token = table[total * 4 + trailing];
  w.u(token.length, token.bits);
  if (total == 0) return;

  // Levels, highest frequency first
  unsigned suffix_length = (total > 10 && trailing < 3) ? 1 : 0;
  for (unsigned k = 0; k < total; k++) {
    int level = nonzero[total - 1 - k];
    if (k < trailing) {
      w.u(1, level < 0 ? 1 : 0);
      continue;
    }
    int code = level > 0 ? 2 * level - 2 : -2 * level - 1;
    if (k == trailing && trailing < 3) code -= 2;
    if (suffix_length == 0) {
      if (code < 14) {
        w.u(unsigned(code), 0);
        w.u(1, 1);
      } else if (code < 30) {
        w.u(14, 0);
        w.u(1, 1);
        w.u(4, unsigned(code - 14));
      } else {
        w.u(15, 0);
        w.u(1, 1);
        w.u(12, unsigned(code - 30));
      }
    } else if (code < (15 << suffix_length)) {
      w.u(unsigned(code >> suffix_length), 0);
      w.u(1, 1);
      w.u(suffix_length, unsigned(code) & ((1u << suffix_length) - 1));
    } else {
      w.u(15, 0);
      w.u(1, 1);
      w.u(12, unsigned(code - (15 << suffix_length)));
    }
    if (suffix_length == 0) suffix_length = 1;
    if ((level < 0 ? -level : level) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  // total_zeros and run_before
  unsigned zeros = positions[total - 1] + 1 - total;
  if (total < max_coeff) {
    const ntv::Code& tz = max_coeff == 4 ? ntv::kTotalZerosChromaDc[total - 1][zeros] : ntv::kTotalZeros[total - 1][zeros];
    w.u(tz.length, tz.bits);
  }
  for (int i = int(total) - 1; i > 0 && zeros > 0; i--) {
    unsigned run = positions[i] - positions[i - 1] - 1;
    const ntv::Code& rb = ntv::kRunBefore[(zeros < 7 ? zeros : 7) - 1][run];
    w.u(rb.length, rb.bits);
    zeros -= run;
  }
}

// A scaling list in zig-zag order as delta_scale values
void write_scaling_list(BitWriter& w, const std::vector<int>& list) {
  int last = 8;
  for (int v : list) {
    int delta = v - last;
    if (delta > 127) delta -= 256;
    if (delta < -128) delta += 256;
    w.se(delta);
    last = v;
  }
}

std::vector<int> ramp_list(unsigned size, int start, int step) {
  std::vector<int> list;
  for (unsigned i = 0; i < size; i++) list.push_back(start + step * int(i) / (size == 16 ? 1 : 4));
  return list;
}

// High SPS with its own scaling lists: Intra Y and Intra Cr sent, the rest by fall-back rule A
std::vector<uint8_t> sps_scaling() {
  BitWriter w;
  w.u(8, 100);
  w.u(8, 0);
  w.u(8, 30);
  w.ue(0);
  w.ue(1);  // chroma_format_idc
  w.ue(0);
  w.ue(0);
  w.u(1, 0);
  w.u(1, 1);  // seq_scaling_matrix_present_flag
  for (unsigned i = 0; i < 8; i++) {
    bool present = i == 0 || i == 2;
    w.u(1, present);
    if (present) write_scaling_list(w, ramp_list(16, i == 0 ? 10 : 24, i == 0 ? 3 : 2));
  }
  w.ue(0);
  w.ue(0);  // POC type 0
  w.ue(4);
  w.ue(2);
  w.u(1, 0);
  w.ue(kWidthMbs - 1);
  w.ue(kHeightMbs - 1);
  w.u(1, 1);
  w.u(1, 1);
  w.u(1, 0);
  w.u(1, 1);  // VUI with bitstream restriction only
  for (int i = 0; i < 5; i++) w.u(1, 0);
  w.u(1, 0);
  w.u(1, 0);
  w.u(1, 0);
  w.u(1, 1);
  w.u(1, 1);
  w.ue(0);
  w.ue(0);
  w.ue(15);
  w.ue(15);
  w.ue(1);  // max_num_reorder_frames
  w.ue(3);
  w.trailing();
  return w.bytes;
}

// PPS 0 sends Intra Cb only, so Intra Y falls back to the SPS (rule B) and Intra Cr to Intra Cb.
// PPS 1 sends no lists and sets constrained_intra_pred_flag.
std::vector<uint8_t> pps_scaling(unsigned id) {
  BitWriter w;
  w.ue(id);
  w.ue(0);
  w.u(1, 0);
  w.u(1, 1);  // bottom_field_pic_order_in_frame_present_flag
  w.ue(0);
  w.ue(0);
  w.ue(0);
  w.u(1, 0);
  w.u(2, 0);
  w.se(id == 0 ? -4 : 2);  // pic_init_qp
  w.se(0);
  w.se(id == 0 ? 3 : -2);  // chroma_qp_index_offset
  w.u(1, 1);
  w.u(1, id == 1);  // constrained_intra_pred_flag
  w.u(1, 0);
  w.u(1, 0);  // transform_8x8_mode_flag
  w.u(1, id == 0);
  if (id == 0)
    for (unsigned i = 0; i < 6; i++) {
      w.u(1, i == 1);
      if (i == 1) write_scaling_list(w, ramp_list(16, 12, 4));
    }
  w.se(id == 0 ? -5 : 1);  // second_chroma_qp_index_offset
  w.trailing();
  return w.bytes;
}

struct ScalingPicture {
  bool idr = false;
  unsigned pps_id = 0;
  unsigned frame_num = 0;
  unsigned poc_lsb = 0;
  int delta_poc_bottom = 0;
  bool p_slice = false;
  unsigned seed = 0;
};

// Intra 16x16 DC macroblocks with luma and chroma DC levels, I_PCM, and P_L0_16x16 in P pictures
std::vector<uint8_t> scaling_slice(const ScalingPicture& p) {
  BitWriter w;
  w.ue(0);
  w.ue(p.idr ? 7 : (p.p_slice ? 5 : 7));
  w.ue(p.pps_id);
  w.u(4, p.frame_num);
  if (p.idr) w.ue(0);
  w.u(8, p.poc_lsb);
  w.se(p.delta_poc_bottom);
  if (p.p_slice) {
    w.u(1, 0);  // num_ref_idx_active_override_flag
    w.u(1, 0);  // ref_pic_list_modification_flag_l0
  }
  if (p.idr) {
    w.u(1, 0);
    w.u(1, 0);
  } else {
    w.u(1, 0);
  }
  w.se(p.seed % 5);  // slice_qp_delta
  w.ue(0);
  w.se(0);
  w.se(0);

  // 0 inter, 1 Intra16x16 without AC, 2 I_PCM
  std::vector<int> kind(kWidthMbs * kHeightMbs, 0);
  for (unsigned mb = 0; mb < kWidthMbs * kHeightMbs; mb++) {
    unsigned x = mb % kWidthMbs;
    unsigned y = mb / kWidthMbs;
    unsigned pick = (x * 3 + y * 5 + p.seed) % 7;
    int k = pick == 0 ? 2 : (p.p_slice && pick >= 4 ? 0 : 1);
    kind[mb] = k;
    if (p.p_slice) w.ue(0);  // mb_skip_run
    if (k == 2) {
      w.ue(p.p_slice ? 30 : 25);
      while (!w.aligned()) w.bit(0);
      for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(p.seed, x, y, i));
      continue;
    }
    if (k == 0) {
      w.ue(0);
      w.se(int((x + p.seed) % 3) - 1);
      w.se(int(y % 3) - 1);
      w.ue(0);
      continue;
    }

    // I_16x16_2_1_0: DC prediction, chroma DC only, no luma AC
    w.ue((p.p_slice ? 5 : 0) + 7);
    w.ue(0);                          // intra_chroma_pred_mode DC
    w.se(int((x + y + p.seed) % 7) - 3);  // mb_qp_delta

    // nC of the DC block from the neighbors' block totals: 16 for I_PCM, 0 otherwise
    int n[2];
    bool available[2] = {x > 0, y > 0};
    n[0] = available[0] && kind[mb - 1] == 2 ? 16 : 0;
    n[1] = available[1] && kind[mb - kWidthMbs] == 2 ? 16 : 0;
    int nc = available[0] && available[1] ? (n[0] + n[1] + 1) >> 1 : (available[0] ? n[0] : (available[1] ? n[1] : 0));
    int dc[16] = {};
    for (unsigned i = 0; i < 16; i++) {
      unsigned r = (x * 7 + y * 11 + i * 13 + p.seed * 17) % 29;
      dc[i] = r < 12 ? int(r % 9) - 4 : 0;
    }
    if ((x + y) % 4 == 1) dc[0] = 40 + int(p.seed);
    write_residual(w, dc, 16, nc);
    for (unsigned plane = 0; plane < 2; plane++) {
      int chroma[4];
      for (unsigned i = 0; i < 4; i++) chroma[i] = int((x + plane * 3 + i * 5 + p.seed) % 7) - 3;
      write_residual(w, chroma, 4, -1);
    }
  }
  w.trailing();
  return w.bytes;
}

// Fall-back rule B, chroma QP offsets, delta_pic_order_cnt_bottom and constrained intra prediction
std::vector<uint8_t> scaling_stream() {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_scaling());
  put_nal(out, 3, 8, pps_scaling(0));
  put_nal(out, 3, 8, pps_scaling(1));
  std::vector<ScalingPicture> pics(4);
  pics[0].idr = true;
  pics[0].seed = 31;
  pics[1].pps_id = 1;
  pics[1].frame_num = 1;
  pics[1].poc_lsb = 4;
  pics[1].delta_poc_bottom = -3;
  pics[1].seed = 32;
  pics[2].pps_id = 1;
  pics[2].frame_num = 2;
  pics[2].poc_lsb = 12;
  pics[2].p_slice = true;
  pics[2].seed = 33;
  pics[3].pps_id = 0;
  pics[3].frame_num = 3;
  pics[3].poc_lsb = 8;
  pics[3].delta_poc_bottom = 1;
  pics[3].p_slice = true;
  pics[3].seed = 34;
  for (const ScalingPicture& p : pics) put_nal(out, 2, p.idr ? 5 : 1, scaling_slice(p));
  return out;
}


// Corner-case streams: CABAC I_PCM placement, level escapes, context tables, cache sets

// SPS of any size in Main or High; High can carry an Intra Y 4x4 scaling list of all ones
std::vector<uint8_t> sps_sized(unsigned profile, unsigned width_mbs, unsigned height_mbs, bool unit_scaling) {
  BitWriter w;
  w.u(8, profile);
  w.u(8, 0);
  w.u(8, 40);  // level 4
  w.ue(0);
  if (profile == 100) {
    w.ue(1);  // chroma_format_idc
    w.ue(0);
    w.ue(0);
    w.u(1, 0);
    w.u(1, unit_scaling);
    if (unit_scaling) {
      // Intra Y sent, Intra Cb and Cr fall back to it, the rest use the default tables
      w.u(1, 1);
      write_scaling_list(w, std::vector<int>(16, 1));
      for (int i = 1; i < 8; i++) w.u(1, 0);
    }
  }
  w.ue(0);  // log2_max_frame_num_minus4
  w.ue(0);  // POC type 0
  w.ue(4);
  w.ue(2);  // max_num_ref_frames
  w.u(1, 0);
  w.ue(width_mbs - 1);
  w.ue(height_mbs - 1);
  w.u(1, 1);  // frame_mbs_only_flag
  w.u(1, 1);  // direct_8x8_inference_flag
  w.u(1, 0);

  // VUI with only the bitstream restriction, one reordered frame
  w.u(1, 1);
  for (int i = 0; i < 5; i++) w.u(1, 0);
  w.u(1, 0);
  w.u(1, 0);
  w.u(1, 0);
  w.u(1, 1);
  w.u(1, 1);
  w.ue(0);
  w.ue(0);
  w.ue(15);
  w.ue(15);
  w.ue(1);
  w.ue(2);
  w.trailing();
  return w.bytes;
}

enum class CornerKind { kSkip, kIntraDc, kPcm };

struct CornerMb {
  CornerKind kind = CornerKind::kIntraDc;
  int dc[16] = {};  // Intra16x16 luma DC levels in scan order
};

struct CornerSlice {
  bool idr = false;
  bool p_slice = false;
  unsigned ref_idc = 2;
  unsigned frame_num = 0;
  unsigned poc_lsb = 0;
  unsigned first_mb = 0;
  unsigned end_mb = 0;
  unsigned cabac_init_idc = 0;
  int qp = 26;
  unsigned width_mbs = kWidthMbs;
  unsigned seed = 0;
};

// coeff_abs_level_minus1 suffix: Exp-Golomb of order 0 in bypass bins (9.3.2.3)
void encode_level_suffix(ntv::CabacEncoder& enc, unsigned value) {
  unsigned k = 0;
  while (value >= (1u << k)) {
    enc.bypass(1);
    value -= 1u << k;
    k++;
  }
  enc.bypass(0);
  while (k-- > 0) enc.bypass((value >> k) & 1);
}

// residual_block_cabac of an Intra16x16 DC block after its coded_block_flag of 1
void encode_dc_block(ntv::CabacEncoder& enc, const int* levels) {
  int last = -1;
  for (int i = 0; i < 16; i++)
    if (levels[i] != 0) last = i;

  // Significance map
  for (int i = 0; i < 15; i++) {
    unsigned significant = levels[i] != 0;
    enc.decision(105 + unsigned(i), significant);
    if (significant) {
      enc.decision(166 + unsigned(i), i == last);
      if (i == last) break;
    }
  }

  // Levels in reverse scan order
  unsigned equal_one = 0;
  unsigned greater_one = 0;
  for (int i = last; i >= 0; i--) {
    if (levels[i] == 0) continue;
    unsigned value = unsigned(levels[i] < 0 ? -levels[i] : levels[i]) - 1;
    enc.decision(227 + (greater_one ? 0 : std::min(4u, 1 + equal_one)), value > 0);
    for (unsigned bin = 1; bin < 14 && bin <= value; bin++)
      enc.decision(227 + 5 + std::min(4u, greater_one), bin < value ? 1 : 0);
    if (value >= 14) encode_level_suffix(enc, value - 14);
    enc.bypass(levels[i] < 0);
    if (value == 0)
      equal_one++;
    else
      greater_one++;
  }
}

// CABAC I or P slice of P_Skip, Intra16x16 DC (no AC, no chroma residual) and I_PCM macroblocks
std::vector<uint8_t> corner_slice(const CornerSlice& s, const std::vector<CornerMb>& mbs) {
  BitWriter w;
  w.ue(s.first_mb);
  w.ue(s.p_slice ? 5 : 7);
  w.ue(0);
  w.u(4, s.frame_num);
  if (s.idr) w.ue(0);
  w.u(8, s.poc_lsb);
  if (s.p_slice) {
    w.u(1, 0);  // num_ref_idx_active_override_flag
    w.u(1, 0);  // ref_pic_list_modification_flag_l0
  }
  if (s.ref_idc != 0) {
    w.u(1, 0);
    if (s.idr) w.u(1, 0);
  }
  if (s.p_slice) w.ue(s.cabac_init_idc);
  w.se(s.qp - 26);
  w.ue(0);
  w.se(0);
  w.se(0);

  // cabac_alignment_one_bit
  while (!w.aligned()) w.bit(1);
  ntv::CabacEngine contexts;
  contexts.init_contexts(s.p_slice ? 0 : 2, s.cabac_init_idc, s.qp);
  ntv::CabacEncoder enc([&w](unsigned bit) { w.bit(bit); });
  enc.load_contexts(contexts);
  enc.start();

  std::vector<int> dc_flag(mbs.size(), 0);
  for (unsigned mb = s.first_mb; mb < s.end_mb; mb++) {
    const CornerMb& m = mbs[mb];
    unsigned x = mb % s.width_mbs;
    unsigned y = mb / s.width_mbs;
    bool left = x > 0 && mb - 1 >= s.first_mb;
    bool top = y > 0 && mb - s.width_mbs >= s.first_mb;
    const CornerMb* left_mb = left ? &mbs[mb - 1] : nullptr;
    const CornerMb* top_mb = top ? &mbs[mb - s.width_mbs] : nullptr;

    // mb_skip_flag: neighbours that are present and not skipped count
    if (s.p_slice) {
      unsigned increment = unsigned(left && left_mb->kind != CornerKind::kSkip) +
                           unsigned(top && top_mb->kind != CornerKind::kSkip);
      enc.decision(11 + increment, m.kind == CornerKind::kSkip);
    }

    // mb_type: intra prefix in P slices, then the I slice bins
    if (m.kind != CornerKind::kSkip) {
      unsigned base = 3;
      if (s.p_slice) {
        enc.decision(14, 1);
        enc.decision(17, 1);
        base = 17;
      } else {
        enc.decision(3 + unsigned(left) + unsigned(top), 1);
      }
      if (m.kind == CornerKind::kPcm) {
        enc.terminate(1);
        while (!w.aligned()) w.bit(0);
        for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(s.seed, x, y, i));
        enc.start();
      } else {
        enc.terminate(0);
        enc.decision(base + (s.p_slice ? 1 : 3), 0);  // no luma AC
        enc.decision(base + (s.p_slice ? 2 : 4), 0);  // no chroma residual
        enc.decision(base + (s.p_slice ? 3 : 6), 1);  // prediction mode 2, DC
        enc.decision(base + (s.p_slice ? 3 : 7), 0);
        enc.decision(64, 0);  // intra_chroma_pred_mode DC
        enc.decision(60, 0);  // mb_qp_delta 0

        // coded_block_flag of the DC block: 1 beside a missing or I_PCM neighbour, 0 beside a skip
        auto flag = [&](bool present, const CornerMb* n, unsigned address) -> unsigned {
          if (!present || n->kind == CornerKind::kPcm) return 1;
          if (n->kind == CornerKind::kSkip) return 0;
          return unsigned(dc_flag[address]);
        };
        unsigned a = flag(left, left_mb, mb - 1);
        unsigned b = flag(top, top_mb, mb - s.width_mbs);
        bool coded = false;
        for (int i = 0; i < 16; i++) coded |= m.dc[i] != 0;
        enc.decision(85 + a + 2 * b, coded);
        if (coded) encode_dc_block(enc, m.dc);
        dc_flag[mb] = coded;
      }
    }
    enc.terminate(mb + 1 == s.end_mb ? 1 : 0);
  }
  while (!w.aligned()) w.bit(0);
  return w.bytes;
}

std::vector<uint8_t> pps_cabac() {
  BitWriter w;
  w.ue(0);
  w.ue(0);
  w.u(1, 1);  // CABAC
  w.u(1, 0);
  w.ue(0);
  w.ue(0);
  w.ue(0);
  w.u(1, 0);
  w.u(2, 0);
  w.se(0);
  w.se(0);
  w.se(0);
  w.u(1, 1);
  w.u(1, 0);
  w.u(1, 0);
  w.trailing();
  return w.bytes;
}

// Small DC levels with a picture-specific pattern; at most three of them, of size one above QP 35
void fill_dc(CornerMb& m, unsigned seed, unsigned mb, int qp) {
  int limit = qp > 35 ? 1 : 3;
  unsigned placed = 0;
  for (unsigned i = 0; i < 16 && placed < 3; i++) {
    unsigned r = (mb * 7 + i * 13 + seed * 17) % 23;
    if (r < 4) {
      int magnitude = 1 + int(r % unsigned(limit));
      m.dc[i] = (r & 1) ? -magnitude : magnitude;
      placed++;
    }
  }
}

// I_PCM back to back, at the end of every slice and right after a slice start, in I and P slices
std::vector<uint8_t> cabac_pcm_edges_stream() {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(77, kWidthMbs, kHeightMbs, false));
  put_nal(out, 3, 8, pps_cabac());
  unsigned count = kWidthMbs * kHeightMbs;
  const unsigned bounds[] = {0, 30, 31, 64, count};
  for (unsigned picture = 0; picture < 3; picture++) {
    std::vector<CornerMb> mbs(count);
    for (unsigned mb = 0; mb < count; mb++) {
      unsigned phase = (mb + picture) % 9;
      bool slice_end = false;
      for (unsigned b : bounds) slice_end |= mb + 1 == b;
      if (phase == 2 || phase == 3 || phase == 4 || slice_end)
        mbs[mb].kind = CornerKind::kPcm;
      else if (picture > 0 && phase >= 6)
        mbs[mb].kind = CornerKind::kSkip;
      else
        fill_dc(mbs[mb], picture, mb, 26);
    }
    for (unsigned i = 0; i + 1 < sizeof(bounds) / sizeof(bounds[0]); i++) {
      CornerSlice s;
      s.idr = picture == 0;
      s.p_slice = picture > 0;
      s.frame_num = picture;
      s.poc_lsb = 2 * picture;
      s.first_mb = bounds[i];
      s.end_mb = bounds[i + 1];
      s.seed = picture + 5;
      put_nal(out, 2, s.idr ? 5 : 1, corner_slice(s, mbs));
    }
  }
  return out;
}

// The largest legal coeff_abs_level_minus1 (32,767 with a minus sign) and its positive
// counterpart. With an Intra Y scaling list of ones at QP 0 a single DC level reconstructs
// inside the 16-bit range of 8.5.10, so the pictures are defined. A level of -32,768 must sit
// at scan position 0, because elsewhere the Hadamard transform turns it into +32,768.
// With beyond set, one macroblock of the middle slice codes 32,768, a level of -32,769.
std::vector<uint8_t> cabac_escape_stream(bool beyond) {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(100, kWidthMbs, kHeightMbs, true));
  put_nal(out, 3, 8, pps_cabac());
  unsigned count = kWidthMbs * kHeightMbs;
  const unsigned bounds[] = {0, 33, 66, count};
  for (unsigned picture = 0; picture < 2; picture++) {
    std::vector<CornerMb> mbs(count);
    for (unsigned mb = 0; mb < count; mb++) {
      fill_dc(mbs[mb], picture + 3, mb, 0);
      unsigned phase = (mb * 5 + picture) % 11;
      if (phase == 1) {
        for (int& level : mbs[mb].dc) level = 0;
        mbs[mb].dc[0] = -32768;
      } else if (phase == 4) {
        for (int& level : mbs[mb].dc) level = 0;
        mbs[mb].dc[(mb + 5) % 16] = 32767;
      } else if (phase == 7) {
        mbs[mb].kind = CornerKind::kPcm;
      }
    }
    if (beyond && picture == 1) {
      for (int& level : mbs[45].dc) level = 0;
      mbs[45].dc[3] = -32769;
    }
    for (unsigned i = 0; i + 1 < sizeof(bounds) / sizeof(bounds[0]); i++) {
      CornerSlice s;
      s.idr = picture == 0;
      s.frame_num = picture;
      s.poc_lsb = 2 * picture;
      s.first_mb = bounds[i];
      s.end_mb = bounds[i + 1];
      s.qp = 0;
      s.seed = picture + 9;
      put_nal(out, 2, s.idr ? 5 : 1, corner_slice(s, mbs));
    }
  }
  return out;
}

// Every cabac_init_idc at slice QPs from 0 to 51: one slice per macroblock row of four P pictures
std::vector<uint8_t> cabac_init_stream() {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(77, kWidthMbs, kHeightMbs, false));
  put_nal(out, 3, 8, pps_cabac());
  unsigned count = kWidthMbs * kHeightMbs;
  const unsigned pictures = 5;
  unsigned slice_index = 0;
  for (unsigned picture = 0; picture < pictures; picture++) {
    for (unsigned row = 0; row < kHeightMbs; row++) {
      CornerSlice s;
      s.idr = picture == 0;
      s.p_slice = picture > 0;
      s.frame_num = picture;
      s.poc_lsb = 2 * picture;
      s.first_mb = row * kWidthMbs;
      s.end_mb = s.first_mb + kWidthMbs;
      s.seed = picture * 3 + row;
      if (s.p_slice) {
        s.cabac_init_idc = slice_index % 3;
        s.qp = int(slice_index * 51 / (kHeightMbs * (pictures - 1) - 1));
        slice_index++;
      }
      std::vector<CornerMb> mbs(count);
      for (unsigned mb = s.first_mb; mb < s.end_mb; mb++) {
        unsigned phase = (mb * 3 + picture) % 7;
        if (phase == 0)
          mbs[mb].kind = CornerKind::kPcm;
        else if (s.p_slice && phase >= 4)
          mbs[mb].kind = CornerKind::kSkip;
        else
          fill_dc(mbs[mb], picture, mb, s.qp);
      }
      put_nal(out, 2, s.idr ? 5 : 1, corner_slice(s, mbs));
    }
  }
  return out;
}

// Intra 16x16 DC picture of a given size with luma and chroma DC levels, for references
std::vector<uint8_t> intra_dc_slice(unsigned width_mbs, unsigned height_mbs, bool idr, unsigned frame_num,
                                    unsigned poc_lsb, unsigned seed) {
  BitWriter w;
  w.ue(0);
  w.ue(7);
  w.ue(0);
  w.u(4, frame_num);
  if (idr) w.ue(0);
  w.u(8, poc_lsb);
  w.u(1, 0);
  if (idr) w.u(1, 0);
  w.se(0);
  w.ue(0);
  w.se(0);
  w.se(0);
  for (unsigned mb = 0; mb < width_mbs * height_mbs; mb++) {
    unsigned x = mb % width_mbs;
    unsigned y = mb / width_mbs;

    // I_16x16_2_1_0, so every neighbour block total is 0 and nC is 0
    w.ue(7);
    w.ue(0);
    w.se(0);
    int dc[16] = {};
    for (unsigned i = 0; i < 16; i++) {
      unsigned r = (x * 7 + y * 11 + i * 13 + seed * 17) % 19;
      dc[i] = r < 10 ? int(r) - 5 : 0;
    }
    write_residual(w, dc, 16, 0);
    for (unsigned plane = 0; plane < 2; plane++) {
      int chroma[4];
      for (unsigned i = 0; i < 4; i++) chroma[i] = int((x * 3 + y + plane * 3 + i * 5 + seed) % 7) - 3;
      write_residual(w, chroma, 4, -1);
    }
  }
  w.trailing();
  return w.bytes;
}

// Motion vector predictor of 4x4 block blk of a B_8x8 macroblock whose neighbours are all in
// other slices, with reference index 0 everywhere (8.4.1.3)
struct Vector {
  int x = 0;
  int y = 0;
};

Vector predict_4x4(const Vector* decoded, unsigned blk) {
  static const unsigned kX[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
  static const unsigned kY[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};
  auto index_of = [&](int x, int y) -> int {
    if (x < 0 || y < 0 || x > 3 || y > 3) return -1;
    for (unsigned i = 0; i < 16; i++)
      if (int(kX[i]) == x && int(kY[i]) == y) return int(i);
    return -1;
  };
  int x = int(kX[blk]);
  int y = int(kY[blk]);
  int a = index_of(x - 1, y);
  int b = index_of(x, y - 1);
  int c = index_of(x + 1, y - 1);
  if (c >= int(blk)) c = -1;
  if (c < 0) c = index_of(x - 1, y - 1);
  Vector zero;
  Vector va = a >= 0 ? decoded[a] : zero;
  Vector vb = b >= 0 ? decoded[b] : zero;
  Vector vc = c >= 0 ? decoded[c] : zero;
  bool ha = a >= 0;
  bool hb = b >= 0;
  bool hc = c >= 0;
  if (!hb && !hc && ha) return va;
  if (int(ha) + int(hb) + int(hc) == 1) return ha ? va : (hb ? vb : vc);
  auto median = [](int p, int q, int r) { return std::max(std::min(p, q), std::min(std::max(p, q), r)); };
  return {median(va.x, vb.x, vc.x), median(va.y, vb.y, vc.y)};
}

// B_8x8 macroblocks of sixteen bi-predicted 4x4 partitions whose 32 windows all sit on one block
// phase: every window starts at column 5 + 128 * i and line 3 + 32 * j of its reference, so the
// windows of a macroblock share the same cache banks whatever power-of-two layout holds them
std::vector<uint8_t> cache_set_stream() {
  const unsigned width_mbs = 32;
  const unsigned height_mbs = 16;
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(77, width_mbs, height_mbs, false));
  put_nal(out, 3, 8, pps());
  put_nal(out, 3, 5, intra_dc_slice(width_mbs, height_mbs, true, 0, 0, 1));
  put_nal(out, 2, 1, intra_dc_slice(width_mbs, height_mbs, false, 1, 16, 2));
  static const unsigned kX[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
  static const unsigned kY[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};
  for (unsigned picture = 0; picture < 2; picture++) {
    for (unsigned mb = 0; mb < width_mbs * height_mbs; mb++) {
      BitWriter w;
      w.ue(mb);
      w.ue(6);
      w.ue(0);
      w.u(4, 2);
      w.u(8, 8 + 4 * picture);
      w.u(1, 1);  // direct_spatial_mv_pred_flag
      w.u(1, 1);
      w.ue(0);
      w.ue(0);
      w.u(1, 0);
      w.u(1, 0);
      w.se(0);
      w.ue(0);
      w.se(0);
      w.se(0);

      w.ue(0);   // mb_skip_run
      w.ue(22);  // B_8x8
      for (int i = 0; i < 4; i++) w.ue(12);  // B_Bi_4x4
      unsigned x = mb % width_mbs;
      unsigned y = mb / width_mbs;
      for (unsigned list = 0; list < 2; list++) {
        Vector decoded[16];
        for (unsigned blk = 0; blk < 16; blk++) {
          unsigned window = (blk * 2 + list + mb + picture * 7) % 32;
          int target_x = 5 + 128 * int(window % 4);
          int target_y = 3 + 32 * int(window / 4);
          Vector mv;
          mv.x = (target_x - int(x * 16 + kX[blk] * 4)) * 4 + 1 + int(list);
          mv.y = (target_y - int(y * 16 + kY[blk] * 4)) * 4 + 2 + int(picture);
          Vector predictor = predict_4x4(decoded, blk);
          w.se(mv.x - predictor.x);
          w.se(mv.y - predictor.y);
          decoded[blk] = mv;
        }
      }
      w.ue(0);  // coded_block_pattern 0
      w.trailing();
      put_nal(out, 0, 1, w.bytes);
    }
  }
  return out;
}

// Explicit weighted prediction in B slices (weighted_bipred_idc 1). Every macroblock is its own
// slice with its own weight table, so the motion vector predictor is zero and each macroblock
// tries other weights, offsets and denominators.
std::vector<uint8_t> weight_b_stream() {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(77, kWidthMbs, kHeightMbs, false));
  BitWriter p;
  p.ue(0);
  p.ue(0);
  p.u(1, 0);  // CAVLC
  p.u(1, 0);
  p.ue(0);
  p.ue(1);  // two list 0 entries by default
  p.ue(1);  // two list 1 entries by default
  p.u(1, 0);
  p.u(2, 1);  // weighted_bipred_idc explicit
  p.se(0);
  p.se(0);
  p.se(0);
  p.u(1, 1);
  p.u(1, 0);
  p.u(1, 0);
  p.trailing();
  put_nal(out, 3, 8, p.bytes);
  put_nal(out, 3, 5, intra_dc_slice(kWidthMbs, kHeightMbs, true, 0, 0, 3));
  put_nal(out, 2, 1, intra_dc_slice(kWidthMbs, kHeightMbs, false, 1, 16, 4));
  for (unsigned picture = 0; picture < 2; picture++) {
    for (unsigned mb = 0; mb < kWidthMbs * kHeightMbs; mb++) {
      unsigned seed = mb * 5 + picture * 3;
      BitWriter w;
      w.ue(mb);
      w.ue(6);
      w.ue(0);
      w.u(4, 2);
      w.u(8, 8 + 4 * picture);
      w.u(1, 1);  // direct_spatial_mv_pred_flag
      w.u(1, 0);  // num_ref_idx_active_override_flag
      w.u(1, 0);
      w.u(1, 0);

      // pred_weight_table: denominators 0 to 7 and weights below half the denominator's unit, so
      // that every pair stays inside the bi-prediction limit of 7.4.3.2. The inferred weight of
      // a clear flag is a whole unit, which at denominator 7 breaks that limit, so every flag is
      // set there.
      unsigned luma_denom = seed % 8;
      unsigned chroma_denom = (seed / 3) % 8;
      w.ue(luma_denom);
      w.ue(chroma_denom);
      for (unsigned list = 0; list < 2; list++) {
        for (unsigned entry = 0; entry < 2; entry++) {
          unsigned r = seed * 7 + list * 11 + entry * 13;
          bool luma = luma_denom == 7 || r % 4 != 0;
          w.u(1, luma);
          if (luma) {
            w.se(int(1u << luma_denom) / 2 + int(r % 8) - 8);
            w.se(int(r % 41) - 20);
          }
          bool chroma = chroma_denom == 7 || r % 3 != 0;
          w.u(1, chroma);
          if (chroma) {
            for (unsigned plane = 0; plane < 2; plane++) {
              w.se(int(1u << chroma_denom) / 2 + int((r + plane) % 7) - 7);
              w.se(int((r + 5 * plane) % 31) - 15);
            }
          }
        }
      }
      w.se(int(seed % 7) - 3);  // slice_qp_delta
      w.ue(0);
      w.se(0);
      w.se(0);

      // B_L0_16x16, B_L1_16x16 or B_Bi_16x16 with reference indices by te(v) over two entries
      unsigned type = 1 + seed % 3;
      w.ue(0);
      w.ue(type);
      for (unsigned list = 0; list < 2; list++)
        if (type == 3 || type == list + 1) w.u(1, ((seed >> list) & 1) ? 0 : 1);
      for (unsigned list = 0; list < 2; list++)
        if (type == 3 || type == list + 1) {
          w.se(int((seed * 3 + list * 5) % 33) - 16);
          w.se(int((seed * 5 + list * 3) % 21) - 10);
        }
      w.ue(0);  // coded_block_pattern 0
      w.trailing();
      put_nal(out, 0, 1, w.bytes);
    }
  }
  return out;
}

// Motion vector differences near twice the level's vector range: 4x2 macroblocks at level 4, an
// I_PCM picture, then a P picture of P_L0_16x16 macroblocks without residual whose vectors stay
// inside the range but change sign between neighbours (H.264 7.4.5.1 and Table A-1)
const unsigned kMvdWidthMbs = 4;
const unsigned kMvdHeightMbs = 2;

// Vectors in quarter samples, in raster order, positive where x + y is even
const Vector kMvdVertical[kMvdWidthMbs * kMvdHeightMbs] = {{9, 2041}, {-3, -2041}, {-9, 2041}, {2, -2041},
                                                          {5, -2041}, {-7, 2047},  {3, -2048}, {-1, 2041}};
const Vector kMvdHorizontal[kMvdWidthMbs * kMvdHeightMbs] = {{8101, 3},  {-8099, -2}, {8098, 1},   {-8102, 0},
                                                            {-8097, -3}, {8191, 2},   {-8192, -1}, {8099, 1}};

// Predictor of a 16x16 partition with reference index 0 among such macroblocks (8.4.1.3)
Vector predict_16x16(const Vector* vectors, unsigned mb) {
  unsigned x = mb % kMvdWidthMbs;
  unsigned y = mb / kMvdWidthMbs;
  bool has_a = x > 0;
  bool has_b = y > 0;
  bool has_c = y > 0 && x + 1 < kMvdWidthMbs;
  bool has_d = y > 0 && x > 0;
  Vector a = has_a ? vectors[mb - 1] : Vector{};
  Vector b = has_b ? vectors[mb - kMvdWidthMbs] : Vector{};
  Vector c = has_c ? vectors[mb - kMvdWidthMbs + 1] : (has_d ? vectors[mb - kMvdWidthMbs - 1] : Vector{});
  bool c_available = has_c || has_d;

  // Take A alone when B and C are missing, or the only neighbour present
  if (!has_b && !c_available) return a;
  if (unsigned(has_a) + unsigned(has_b) + unsigned(c_available) == 1) return has_b ? b : c;

  // Take the median, a missing neighbour counting as zero
  auto median = [](int p, int q, int r) { return std::max(std::min(p, q), std::min(std::max(p, q), r)); };
  return Vector{median(a.x, b.x, c.x), median(a.y, b.y, c.y)};
}

// mvd_l0 component: TU prefix with cMax 9 on contexts, UEG3 suffix and sign in bypass (9.3.2.3)
void encode_mvd(ntv::CabacEncoder& enc, unsigned base, unsigned neighbour_sum, int value) {
  unsigned magnitude = unsigned(std::abs(value));
  enc.decision(base + (neighbour_sum < 3 ? 0 : (neighbour_sum > 32 ? 2 : 1)), magnitude > 0);
  if (magnitude == 0) return;
  for (unsigned bin = 1; bin < 9; bin++) {
    enc.decision(base + std::min(bin + 2, 6u), magnitude > bin);
    if (magnitude <= bin) break;
  }
  if (magnitude >= 9) {
    unsigned suffix = magnitude - 9;
    unsigned k = 3;
    while (suffix >= (1u << k)) {
      enc.bypass(1);
      suffix -= 1u << k;
      k++;
    }
    enc.bypass(0);
    while (k-- > 0) enc.bypass((suffix >> k) & 1);
  }
  enc.bypass(value < 0);
}

// The IDR I_PCM slice when vectors is null, else the P slice, deblocking off
std::vector<uint8_t> mvd_slice(bool cabac, const Vector* vectors) {
  bool p_slice = vectors != nullptr;
  BitWriter w;
  w.ue(0);
  w.ue(p_slice ? 5 : 7);
  w.ue(0);
  w.u(4, p_slice ? 1 : 0);
  if (!p_slice) w.ue(0);
  w.u(8, p_slice ? 2 : 0);
  if (p_slice) {
    w.u(1, 0);  // num_ref_idx_active_override_flag
    w.u(1, 0);  // ref_pic_list_modification_flag_l0
    w.u(1, 0);  // adaptive_ref_pic_marking_mode_flag
  } else {
    w.u(1, 0);
    w.u(1, 0);
  }
  if (cabac && p_slice) w.ue(0);  // cabac_init_idc
  w.se(0);
  w.ue(1);  // disable_deblocking_filter_idc

  // Form the differences
  const unsigned count = kMvdWidthMbs * kMvdHeightMbs;
  Vector mvd[count];
  for (unsigned mb = 0; p_slice && mb < count; mb++) {
    Vector predictor = predict_16x16(vectors, mb);
    mvd[mb] = Vector{vectors[mb].x - predictor.x, vectors[mb].y - predictor.y};
  }

  // Write CAVLC macroblocks
  if (!cabac) {
    for (unsigned mb = 0; mb < count; mb++) {
      if (p_slice) {
        w.ue(0);
        w.ue(0);
        w.se(mvd[mb].x);
        w.se(mvd[mb].y);
        w.ue(0);
        continue;
      }
      w.ue(25);
      while (!w.aligned()) w.bit(0);
      for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(231, mb % kMvdWidthMbs, mb / kMvdWidthMbs, i));
    }
    w.trailing();
    return w.bytes;
  }

  // Start CABAC after the alignment bits
  while (!w.aligned()) w.bit(1);
  ntv::CabacEngine contexts;
  contexts.init_contexts(p_slice ? 0 : 2, 0, 26);
  ntv::CabacEncoder enc([&w](unsigned bit) { w.bit(bit); });
  enc.load_contexts(contexts);
  enc.start();
  for (unsigned mb = 0; mb < count; mb++) {
    unsigned x = mb % kMvdWidthMbs;
    unsigned y = mb / kMvdWidthMbs;
    unsigned left = x > 0 ? 1 : 0;
    unsigned top = y > 0 ? 1 : 0;

    // Write I_PCM and restart the engine
    if (!p_slice) {
      enc.decision(3 + left + top, 1);
      enc.terminate(1);
      while (!w.aligned()) w.bit(0);
      for (unsigned i = 0; i < 384; i++) w.u(8, pcm_sample(231, x, y, i));
      enc.start();
      enc.terminate(mb + 1 == count ? 1 : 0);
      continue;
    }

    // Code mb_skip_flag and P_L0_16x16
    enc.decision(11 + left + top, 0);
    enc.decision(14, 0);
    enc.decision(15, 0);
    enc.decision(16, 0);

    // Code both mvd components
    unsigned sum_x = (left ? unsigned(std::abs(mvd[mb - 1].x)) : 0) +
                     (top ? unsigned(std::abs(mvd[mb - kMvdWidthMbs].x)) : 0);
    unsigned sum_y = (left ? unsigned(std::abs(mvd[mb - 1].y)) : 0) +
                     (top ? unsigned(std::abs(mvd[mb - kMvdWidthMbs].y)) : 0);
    encode_mvd(enc, 40, sum_x, mvd[mb].x);
    encode_mvd(enc, 47, sum_y, mvd[mb].y);

    // Code coded_block_pattern 0 against uncoded neighbours
    enc.decision(73 + left + 2 * top, 0);
    enc.decision(73 + 1 + 2 * top, 0);
    enc.decision(73 + left + 2, 0);
    enc.decision(73 + 1 + 2, 0);
    enc.decision(77, 0);
    enc.terminate(mb + 1 == count ? 1 : 0);
  }
  while (!w.aligned()) w.bit(0);
  return w.bytes;
}

std::vector<uint8_t> mvd_stream(bool vertical, bool cabac) {
  std::vector<uint8_t> out;
  put_nal(out, 3, 7, sps_sized(100, kMvdWidthMbs, kMvdHeightMbs, false));
  put_nal(out, 3, 8, pps(cabac));
  put_nal(out, 3, 5, mvd_slice(cabac, nullptr));
  put_nal(out, 2, 1, mvd_slice(cabac, vertical ? kMvdVertical : kMvdHorizontal));
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: ntv_stream_writer marking|gap|cabac_pcm|b_lists|scaling|gap_mmco5|fields|b_fields|field_marking|paff_mixed|field_mmco5|field_mmco5_second|paff_frame_direct|mbaff_constrained_dc|unpaired_field|field_far|mbaff_far|paff_mbaff|mbaff_weighted|mbaff_cabac_pcm|paff_mbaff_direct|bad_refs|gap_one_ref|gap_mmco12|gap_nonref|cabac_pcm_edges|cabac_escape|cabac_escape_beyond|cabac_init|cache_set|weight_b|mvd_vertical_cavlc|mvd_vertical_cabac|mvd_horizontal_cavlc|mvd_horizontal_cabac <out.264>\n");
    return 2;
  }
  std::string kind = argv[1];
  std::vector<uint8_t> bytes;
  if (kind == "marking")
    bytes = marking_stream();
  else if (kind == "gap")
    bytes = gap_stream();
  else if (kind == "cabac_pcm")
    bytes = cabac_pcm_stream();
  else if (kind == "b_lists")
    bytes = b_list_stream();
  else if (kind == "scaling")
    bytes = scaling_stream();
  else if (kind == "gap_mmco5")
    bytes = gap_mmco5_stream();
  else if (kind == "fields")
    bytes = field_stream();
  else if (kind == "b_fields")
    bytes = b_field_stream();
  else if (kind == "field_marking")
    bytes = field_marking_stream();
  else if (kind == "paff_mixed")
    bytes = paff_mixed_stream();
  else if (kind == "field_mmco5")
    bytes = field_mmco5_stream();
  else if (kind == "mbaff_constrained_dc")
    bytes = mbaff_constrained_dc_stream();
  else if (kind == "paff_frame_direct")
    bytes = paff_frame_direct_stream();
  else if (kind == "field_mmco5_second")
    bytes = field_mmco5_second_stream();
  else if (kind == "unpaired_field")
    bytes = unpaired_field_stream();
  else if (kind == "field_far")
    bytes = field_far_stream();
  else if (kind == "mbaff_far")
    bytes = mbaff_far_stream();
  else if (kind == "paff_mbaff")
    bytes = paff_mbaff_stream();
  else if (kind == "mbaff_weighted")
    bytes = mbaff_weighted_stream();
  else if (kind == "mbaff_cabac_pcm")
    bytes = mbaff_cabac_pcm_stream();
  else if (kind == "paff_mbaff_direct")
    bytes = paff_mbaff_direct_stream();
  else if (kind == "bad_refs")
    bytes = bad_ref_stream();
  else if (kind == "gap_one_ref")
    bytes = gap_one_ref_stream();
  else if (kind == "gap_mmco12")
    bytes = gap_mmco12_stream();
  else if (kind == "gap_nonref")
    bytes = gap_nonref_stream();
  else if (kind == "cabac_pcm_edges")
    bytes = cabac_pcm_edges_stream();
  else if (kind == "cabac_escape")
    bytes = cabac_escape_stream(false);
  else if (kind == "cabac_escape_beyond")
    bytes = cabac_escape_stream(true);
  else if (kind == "cabac_init")
    bytes = cabac_init_stream();
  else if (kind == "cache_set")
    bytes = cache_set_stream();
  else if (kind == "weight_b")
    bytes = weight_b_stream();
  else if (kind == "mvd_vertical_cavlc")
    bytes = mvd_stream(true, false);
  else if (kind == "mvd_vertical_cabac")
    bytes = mvd_stream(true, true);
  else if (kind == "mvd_horizontal_cavlc")
    bytes = mvd_stream(false, false);
  else if (kind == "mvd_horizontal_cabac")
    bytes = mvd_stream(false, true);
  else {
    std::fprintf(stderr, "writer: unknown stream %s\n", argv[1]);
    return 2;
  }
  std::ofstream out(argv[2], std::ios::binary);
  out.write(reinterpret_cast<const char*>(bytes.data()), std::streamsize(bytes.size()));
  std::printf("writer: %s, %zu bytes\n", argv[2], bytes.size());
  return out ? 0 : 1;
}
