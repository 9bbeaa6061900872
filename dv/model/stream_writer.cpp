// Stream writer for marking and POC cases
#include <algorithm>
#include <cstdint>
#include <cstdio>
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

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: ntv_stream_writer marking|gap|cabac_pcm|b_lists|scaling|gap_mmco5|fields|b_fields|field_marking|paff_mixed|field_mmco5|mbaff_far|paff_mbaff|mbaff_weighted|mbaff_cabac_pcm|paff_mbaff_direct|bad_refs|gap_one_ref <out.264>\n");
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
  else {
    std::fprintf(stderr, "writer: unknown stream %s\n", argv[1]);
    return 2;
  }
  std::ofstream out(argv[2], std::ios::binary);
  out.write(reinterpret_cast<const char*>(bytes.data()), std::streamsize(bytes.size()));
  std::printf("writer: %s, %zu bytes\n", argv[2], bytes.size());
  return out ? 0 : 1;
}
