// Slice data and macroblock layer
#include "slice_data.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "cabac_engine.h"
#include "cavlc_tables.h"

namespace ntv {

namespace {

// mvd_l0 and mvd_l1 range in quarter samples, -8192 to 8191.75 luma samples (H.264 7.4.5.1)
constexpr int kMvdMin = -32768;
constexpr int kMvdMax = 32767;

// Position of a luma 4x4 block in 4x4 units, and back
unsigned block_x(unsigned blk) { return ((blk >> 2) & 1) * 2 + (blk & 1); }
unsigned block_y(unsigned blk) { return ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1); }
unsigned block_index(unsigned x, unsigned y) { return (y >> 1) * 8 + (x >> 1) * 4 + (y & 1) * 2 + (x & 1); }

struct InterType {
  const char* name;
  uint8_t part;
  uint8_t pred[2];
};

// P mb_type 0 to 4, H.264 Table 7-13
const InterType kPTypes[5] = {{"P_L0_16x16", PART_16X16, {PRED_L0, 0}},
                              {"P_L0_L0_16x8", PART_16X8, {PRED_L0, PRED_L0}},
                              {"P_L0_L0_8x16", PART_8X16, {PRED_L0, PRED_L0}},
                              {"P_8x8", PART_8X8, {0, 0}},
                              {"P_8x8ref0", PART_8X8, {0, 0}}};

// B mb_type 0 to 22, H.264 Table 7-14
const InterType kBTypes[23] = {{"B_Direct_16x16", PART_8X8, {0, 0}},
                               {"B_L0_16x16", PART_16X16, {PRED_L0, 0}},
                               {"B_L1_16x16", PART_16X16, {PRED_L1, 0}},
                               {"B_Bi_16x16", PART_16X16, {PRED_BI, 0}},
                               {"B_L0_L0_16x8", PART_16X8, {PRED_L0, PRED_L0}},
                               {"B_L0_L0_8x16", PART_8X16, {PRED_L0, PRED_L0}},
                               {"B_L1_L1_16x8", PART_16X8, {PRED_L1, PRED_L1}},
                               {"B_L1_L1_8x16", PART_8X16, {PRED_L1, PRED_L1}},
                               {"B_L0_L1_16x8", PART_16X8, {PRED_L0, PRED_L1}},
                               {"B_L0_L1_8x16", PART_8X16, {PRED_L0, PRED_L1}},
                               {"B_L1_L0_16x8", PART_16X8, {PRED_L1, PRED_L0}},
                               {"B_L1_L0_8x16", PART_8X16, {PRED_L1, PRED_L0}},
                               {"B_L0_Bi_16x8", PART_16X8, {PRED_L0, PRED_BI}},
                               {"B_L0_Bi_8x16", PART_8X16, {PRED_L0, PRED_BI}},
                               {"B_L1_Bi_16x8", PART_16X8, {PRED_L1, PRED_BI}},
                               {"B_L1_Bi_8x16", PART_8X16, {PRED_L1, PRED_BI}},
                               {"B_Bi_L0_16x8", PART_16X8, {PRED_BI, PRED_L0}},
                               {"B_Bi_L0_8x16", PART_8X16, {PRED_BI, PRED_L0}},
                               {"B_Bi_L1_16x8", PART_16X8, {PRED_BI, PRED_L1}},
                               {"B_Bi_L1_8x16", PART_8X16, {PRED_BI, PRED_L1}},
                               {"B_Bi_Bi_16x8", PART_16X8, {PRED_BI, PRED_BI}},
                               {"B_Bi_Bi_8x16", PART_8X16, {PRED_BI, PRED_BI}},
                               {"B_8x8", PART_8X8, {0, 0}}};

struct SubType {
  uint8_t part;
  uint8_t pred;
};

// sub_mb_type, H.264 Tables 7-17 and 7-18
const SubType kPSub[4] = {{SUB_8X8, PRED_L0}, {SUB_8X4, PRED_L0}, {SUB_4X8, PRED_L0}, {SUB_4X4, PRED_L0}};
const SubType kBSub[13] = {{SUB_8X8, PRED_DIRECT}, {SUB_8X8, PRED_L0}, {SUB_8X8, PRED_L1}, {SUB_8X8, PRED_BI},
                           {SUB_8X4, PRED_L0},     {SUB_4X8, PRED_L0}, {SUB_8X4, PRED_L1}, {SUB_4X8, PRED_L1},
                           {SUB_8X4, PRED_BI},     {SUB_4X8, PRED_BI}, {SUB_4X4, PRED_L0}, {SUB_4X4, PRED_L1},
                           {SUB_4X4, PRED_BI}};

// First 4x4 block of each sub-partition, relative to the 8x8 block
const uint8_t kSubFirst[4][4] = {{0}, {0, 2}, {0, 1}, {0, 1, 2, 3}};
const uint8_t kSubCount[4] = {1, 2, 2, 4};

// CABAC context offsets per ctxBlockCat 0 to 4, H.264 Table 9-40
const unsigned kCbfCatOffset[5] = {0, 4, 8, 12, 16};
const unsigned kSigCatOffset[5] = {0, 15, 29, 44, 47};
const unsigned kAbsCatOffset[5] = {0, 10, 20, 30, 39};

// ctxIdxInc of significant_coeff_flag (frame, field) and last_significant_coeff_flag for 8x8 blocks,
// H.264 Table 9-43
const uint8_t kSig8x8[2][64] = {
    {0, 1,  2,  3,  4,  5,  5,  4,  4,  3,  3,  4,  4,  4,  5,  5,  4,  4,  4,  4,  3,  3,
     6, 7,  7,  7,  8,  9,  10, 9,  8,  7,  7,  6,  11, 12, 13, 11, 6,  7,  8,  9,  14, 10,
     9, 8,  6,  11, 12, 13, 11, 6,  9,  14, 10, 9,  11, 12, 13, 11, 14, 10, 12, 0},
    {0,  1,  1,  2,  2,  3,  3,  4,  5,  6,  7,  7,  7,  8,  4,  5,  6,  9,  10, 10, 8,  11,
     12, 11, 9,  9,  10, 10, 8,  11, 12, 11, 9,  9,  10, 10, 8,  11, 12, 11, 9,  9,  10, 10,
     8,  13, 13, 9,  9,  10, 10, 8,  13, 13, 9,  9,  10, 10, 14, 14, 14, 14, 14, 0}};
const uint8_t kLast8x8[64] = {0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2,
                              2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4,
                              4, 4, 4, 4, 5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 8};

// Residual block kinds, ctxBlockCat
enum BlockCat : unsigned { CAT_LUMA_DC = 0, CAT_LUMA_AC = 1, CAT_LUMA_4X4 = 2, CAT_CHROMA_DC = 3, CAT_CHROMA_AC = 4, CAT_LUMA_8X8 = 5 };

// Neighbor 4x4 block, with mb null when the macroblock is not available
struct BlockRef {
  const MbInfo* mb;
  unsigned blk;
};

// Neighbouring location, 6.4.12; addr is -1 when not available
struct Location {
  int addr;
  int x;
  int y;
};

bool uses_list(unsigned pred, unsigned list) {
  if (pred == PRED_BI) return true;
  return pred == (list ? PRED_L1 : PRED_L0);
}

class MacroblockDecoder {
 public:
  MacroblockDecoder(BitReader& bits, SliceContext& context)
      : bits_(bits),
        context_(context),
        sps_(*context.sps),
        pps_(*context.pps),
        header_(*context.header),
        mbs_(*context.mbs) {
    qp_ = header_.slice_qp;
    field_ = header_.field_pic;
    scan4_ = field_ ? kField4x4 : kZigzag4x4;
    scan8_ = field_ ? kField8x8 : kZigzag8x8;
  }

  SliceOutcome run(const NalUnit& nal, const std::function<void(const MbRec&, const std::string&)>& emit);

 private:
  // Syntax elements that differ between CAVLC and CABAC
  unsigned read_mb_type();
  unsigned read_sub_mb_type();
  unsigned read_ref_idx(unsigned list, unsigned blk, unsigned refs);
  int read_mvd(unsigned list, unsigned component, unsigned blk);
  unsigned read_cbp(bool intra_nxn);
  int read_qp_delta();
  bool read_t8x8();
  unsigned read_chroma_mode();
  unsigned cabac_intra_type(unsigned offset, bool intra_slice);
  unsigned cabac_residual(unsigned cat, unsigned plane, unsigned blk, unsigned max_coeff, int* levels);
  unsigned coded_block_condition(unsigned cat, unsigned plane, unsigned blk, bool left) const;
  BlockRef luma_neighbor(unsigned blk, bool left) const;
  BlockRef chroma_neighbor(unsigned blk, bool left) const;
  Location locate(int x, int y, int max_w, int max_h) const;
  int pair_neighbor(int dx, int dy) const;
  bool infer_field() const;
  bool read_field_flag();
  void set_field(bool field);
  // Field macroblocks of an MBAFF frame address each field of a list entry, 7.4.5.1
  unsigned field_refs(unsigned list) const { return header_.num_ref_idx_active[list] * (mb_field_ ? 2 : 1); }
  const MbInfo& mb_at(int addr) const { return addr == int(addr_) ? info_ : mbs_[addr]; }
  SliceOutcome run_mbaff(const std::function<void(const MbRec&, const std::string&)>& emit);
  void release_top(const std::function<void(const MbRec&, const std::string&)>& emit);
  void fill_motion(unsigned list, const uint8_t* blocks, unsigned count, int ref, Mv mvd);
  // Every bin is checked against the end of the slice data, so a macroblock that needs a bit
  // beyond the rbsp_stop_one_bit is never committed
  void check_overrun() const {
    if (engine_.overrun()) throw SyntaxError("read past the end of the slice data");
  }
  unsigned decision(unsigned ctx) {
    unsigned bin = unsigned(engine_.decision(ctx));
    check_overrun();
    return bin;
  }
  int bypass() {
    int bin = engine_.bypass();
    check_overrun();
    return bin;
  }
  int terminate() {
    int bin = engine_.terminate();
    check_overrun();
    return bin;
  }
  void start_engine(std::size_t bit_position) {
    engine_.start(bit_position);
    check_overrun();
    if (engine_.offset() >= 510) throw SyntaxError("illegal CABAC start offset");
  }

  void begin_mb(unsigned addr);
  void skip_mb();
  void macroblock_layer();
  void intra_modes_nxn(const std::array<bool, 16>& prev, const std::array<uint8_t, 16>& rem, bool t8x8);
  void check_intra_neighbors(bool intra16);
  void inter_pred(const InterType& type);
  void sub_mb_pred(bool ref0);
  void residual(bool intra16);
  unsigned residual_block(int nc, unsigned start, unsigned end, unsigned max_coeff, int* levels);
  int luma_nc(unsigned blk) const;
  int chroma_nc(unsigned plane, unsigned blk) const;
  int neighbor_mb(int dx, int dy) const;
  int neighbor_mb_at(unsigned current, int dx, int dy) const;
  void add_coefs(unsigned block, const int* levels, unsigned count, const uint8_t* positions);
  void finish(const std::function<void(const MbRec&, const std::string&)>& emit, const char* type_name);

  BitReader& bits_;
  SliceContext& context_;
  const Sps& sps_;
  const Pps& pps_;
  const SliceHeader& header_;
  std::vector<MbInfo>& mbs_;
  int qp_;
  bool field_;
  const uint8_t* scan4_;
  const uint8_t* scan8_;
  unsigned addr_ = 0;
  MbRec rec_;
  MbInfo info_;
  const char* finish_name_ = "";
  bool cabac_ = false;
  CabacEngine engine_;
  bool prev_qp_delta_nonzero_ = false;
  uint64_t residual_bins_ = 0;
  bool mbaff_ = false;
  bool mb_field_ = false;
  bool holding_top_ = false;
  MbRec held_rec_;
  std::string held_line_;
  unsigned emitted_ = 0;
  const char* element_ = "";
};

int MacroblockDecoder::neighbor_mb(int dx, int dy) const {
  if (mbaff_) return locate(dx, dy, 16, 16).addr;
  return neighbor_mb_at(addr_, dx, dy);
}

int MacroblockDecoder::neighbor_mb_at(unsigned current, int dx, int dy) const {
  int x = int(current % context_.width_mbs) + dx;
  int y = int(current / context_.width_mbs) + dy;
  if (x < 0 || y < 0 || x >= int(context_.width_mbs)) return -1;
  int addr = y * int(context_.width_mbs) + x;
  if (addr >= int(current)) return -1;
  const MbInfo& n = mbs_[addr];
  if (!n.decoded || n.slice != context_.slice_index) return -1;
  return addr;
}

// Top macroblock of a neighbouring pair, 6.4.10, or -1
int MacroblockDecoder::pair_neighbor(int dx, int dy) const {
  unsigned pair = addr_ / 2;
  int x = int(pair % context_.width_mbs) + dx;
  int y = int(pair / context_.width_mbs) + dy;
  if (x < 0 || y < 0 || x >= int(context_.width_mbs)) return -1;
  int top = 2 * (y * int(context_.width_mbs) + x);
  if (top >= int(addr_) - int(addr_ & 1)) return -1;
  const MbInfo& n = mbs_[top];
  if (!n.decoded || n.slice != context_.slice_index) return -1;
  return top;
}

// Neighbouring luma or chroma location, 6.4.12.1 and Table 6-4 for MBAFF frames
Location MacroblockDecoder::locate(int x, int y, int max_w, int max_h) const {
  Location none{-1, 0, 0};
  if (x >= 0 && x < max_w && y >= 0 && y < max_h) return Location{int(addr_), x, y};
  if (y >= max_h || (x >= max_w && y >= 0)) return none;
  int wrap_x = (x + max_w) % max_w;

  // Frame and field pictures
  if (!mbaff_) {
    int dx = x < 0 ? -1 : (x >= max_w ? 1 : 0);
    int dy = y < 0 ? -1 : 0;
    int addr = neighbor_mb_at(addr_, dx, dy);
    if (addr < 0) return none;
    return Location{addr, wrap_x, (y + max_h) % max_h};
  }

  // Pairs of an MBAFF frame
  bool top = (addr_ & 1) == 0;
  bool frame = !mb_field_;
  int addr = -1;
  int ym = y;
  if (x < 0 && y < 0) {
    if (frame && top) {
      int d = pair_neighbor(-1, -1);
      if (d < 0) return none;
      addr = d + 1;
    } else if (frame) {
      int a = pair_neighbor(-1, 0);
      if (a < 0) return none;
      if (mbs_[a].field) {
        addr = a + 1;
        ym = (y + max_h) >> 1;
      } else {
        addr = a;
      }
    } else {
      int d = pair_neighbor(-1, -1);
      if (d < 0) return none;
      if (!top) {
        addr = d + 1;
      } else if (!mbs_[d].field) {
        addr = d + 1;
        ym = 2 * y;
      } else {
        addr = d;
      }
    }
  } else if (x < 0) {
    int a = pair_neighbor(-1, 0);
    if (a < 0) return none;
    bool a_field = mbs_[a].field;
    if (frame) {
      if (!a_field) {
        addr = top ? a : a + 1;
      } else {
        addr = a + (y & 1);
        ym = top ? y >> 1 : (y + max_h) >> 1;
      }
    } else if (!a_field) {
      int row = 2 * y + (top ? 0 : 1);
      addr = row < max_h ? a : a + 1;
      ym = row < max_h ? row : row - max_h;
    } else {
      addr = top ? a : a + 1;
    }
  } else if (x < max_w) {
    if (frame) {
      if (top) {
        int b = pair_neighbor(0, -1);
        if (b < 0) return none;
        addr = b + 1;
      } else {
        addr = int(addr_) - 1;
      }
    } else {
      int b = pair_neighbor(0, -1);
      if (b < 0) return none;
      if (!top) {
        addr = b + 1;
      } else if (!mbs_[b].field) {
        addr = b + 1;
        ym = 2 * y;
      } else {
        addr = b;
      }
    }
  } else {
    if (frame && !top) return none;
    int c = pair_neighbor(1, -1);
    if (c < 0) return none;
    if (frame || !top) {
      addr = c + 1;
    } else if (!mbs_[c].field) {
      addr = c + 1;
      ym = 2 * y;
    } else {
      addr = c;
    }
  }
  return Location{addr, wrap_x, (ym + max_h) % max_h};
}

BlockRef MacroblockDecoder::luma_neighbor(unsigned blk, bool left) const {
  int x = int(block_x(blk)) * 4 - (left ? 1 : 0);
  int y = int(block_y(blk)) * 4 - (left ? 0 : 1);
  Location n = locate(x, y, 16, 16);
  if (n.addr < 0) return BlockRef{nullptr, 0};
  return BlockRef{&mb_at(n.addr), block_index(unsigned(n.x) / 4, unsigned(n.y) / 4)};
}

BlockRef MacroblockDecoder::chroma_neighbor(unsigned blk, bool left) const {
  int x = int(blk & 1) * 4 - (left ? 1 : 0);
  int y = int(blk >> 1) * 4 - (left ? 0 : 1);
  Location n = locate(x, y, 8, 8);
  if (n.addr < 0) return BlockRef{nullptr, 0};
  return BlockRef{&mb_at(n.addr), unsigned(n.y / 4) * 2 + unsigned(n.x / 4)};
}

// Inferred mb_field_decoding_flag of a pair without the flag, 7.4.4
bool MacroblockDecoder::infer_field() const {
  int a = pair_neighbor(-1, 0);
  if (a >= 0) return mbs_[a].field;
  int b = pair_neighbor(0, -1);
  if (b >= 0) return mbs_[b].field;
  return false;
}

bool MacroblockDecoder::read_field_flag() {
  element_ = "mb_field_decoding_flag";
  if (!cabac_) return bits_.u(1) != 0;
  int a = pair_neighbor(-1, 0);
  int b = pair_neighbor(0, -1);
  unsigned inc = unsigned(a >= 0 && mbs_[a].field) + unsigned(b >= 0 && mbs_[b].field);
  return decision(70 + inc) != 0;
}

// Scans and CABAC context sets follow the macroblock's own field flag
void MacroblockDecoder::set_field(bool field) {
  mb_field_ = field;
  field_ = header_.field_pic || field;
  scan4_ = field_ ? kField4x4 : kZigzag4x4;
  scan8_ = field_ ? kField8x8 : kZigzag8x8;
}

// Motion facts of the 4x4 blocks of one partition, for later CABAC contexts
void MacroblockDecoder::fill_motion(unsigned list, const uint8_t* blocks, unsigned count, int ref, Mv mvd) {
  for (unsigned i = 0; i < count; i++) {
    info_.ref_idx[list][blocks[i]] = int8_t(ref);
    info_.mvd[list][blocks[i]] = mvd;
  }
}

// mb_type, 9.3.2.5 and 9.3.3.1.1.3
unsigned MacroblockDecoder::cabac_intra_type(unsigned offset, bool intra_slice) {
  unsigned inc = 0;
  if (intra_slice) {
    int a = neighbor_mb(-1, 0);
    int b = neighbor_mb(0, -1);
    inc = unsigned(a >= 0 && !mbs_[a].intra_nxn) + unsigned(b >= 0 && !mbs_[b].intra_nxn);
  }
  if (!decision(offset + inc)) return 0;
  if (terminate()) return 25;
  unsigned luma = decision(offset + (intra_slice ? 3 : 1));
  unsigned chroma = decision(offset + (intra_slice ? 4 : 2));
  if (chroma) chroma += decision(offset + (intra_slice ? 5 : 2));
  unsigned pred = decision(offset + (intra_slice ? 6 : 3)) << 1;
  pred |= decision(offset + (intra_slice ? 7 : 3));
  return 1 + pred + 4 * chroma + 12 * luma;
}

unsigned MacroblockDecoder::read_mb_type() {
  element_ = "mb_type";
  unsigned slice_type = header_.slice_type;
  if (!cabac_) return bits_.ue_max(slice_type == 2 ? 25 : (slice_type == 0 ? 30 : 48), "mb_type");
  if (slice_type == 2) return cabac_intra_type(3, true);
  if (slice_type == 0) {
    if (decision(14)) return 5 + cabac_intra_type(17, false);
    if (!decision(15)) return decision(16) ? 3 : 0;
    return decision(17) ? 1 : 2;
  }
  int a = neighbor_mb(-1, 0);
  int b = neighbor_mb(0, -1);
  unsigned inc = unsigned(a >= 0 && !mbs_[a].direct16) + unsigned(b >= 0 && !mbs_[b].direct16);
  if (!decision(27 + inc)) return 0;
  if (!decision(27 + 3)) return 1 + decision(27 + 5);
  unsigned bits = decision(27 + 4) << 3;
  bits |= decision(27 + 5) << 2;
  bits |= decision(27 + 5) << 1;
  bits |= decision(27 + 5);
  if (bits < 8) return bits + 3;
  if (bits == 13) return 23 + cabac_intra_type(32, false);
  if (bits == 14) return 11;
  if (bits == 15) return 22;
  bits = (bits << 1) | decision(27 + 5);
  return bits - 4;
}

unsigned MacroblockDecoder::read_sub_mb_type() {
  element_ = "sub_mb_type";
  bool b_slice = header_.slice_type == 1;
  if (!cabac_) return bits_.ue_max(b_slice ? 12 : 3, "sub_mb_type");
  if (!b_slice) {
    if (decision(21)) return 0;
    if (!decision(22)) return 1;
    return decision(23) ? 2 : 3;
  }
  if (!decision(36)) return 0;
  if (!decision(37)) return 1 + decision(39);
  unsigned type = 3;
  if (decision(38)) {
    if (decision(39)) return 11 + decision(39);
    type += 4;
  }
  type += 2 * decision(39);
  type += decision(39);
  return type;
}

unsigned MacroblockDecoder::read_ref_idx(unsigned list, unsigned blk, unsigned refs) {
  element_ = list ? "ref_idx_l1" : "ref_idx_l0";
  unsigned v;
  if (!cabac_) {
    v = bits_.te(refs - 1);
  } else {
    auto condition = [&](const BlockRef& n) {
      int above = (mbaff_ && !mb_field_ && n.mb && n.mb->field) ? 1 : 0;
      return n.mb && !n.mb->skip && !n.mb->intra && !n.mb->direct[n.blk] && n.mb->ref_idx[list][n.blk] > above;
    };
    unsigned inc = unsigned(condition(luma_neighbor(blk, true))) + 2 * unsigned(condition(luma_neighbor(blk, false)));
    v = 0;
    unsigned ctx = 54 + inc;
    while (decision(ctx)) {
      v++;
      ctx = 54 + (v == 1 ? 4 : 5);
      if (v >= 32) throw SyntaxError("ref_idx out of range");
    }
  }
  if (v >= refs) throw SyntaxError("ref_idx out of range");
  return v;
}

int MacroblockDecoder::read_mvd(unsigned list, unsigned component, unsigned blk) {
  element_ = list ? "mvd_l1" : "mvd_l0";
  int v;
  if (!cabac_) {
    v = bits_.se();
  } else {
    auto magnitude = [&](const BlockRef& n) {
      if (!n.mb || n.mb->skip || n.mb->intra || n.mb->direct[n.blk]) return 0;
      const Mv& m = n.mb->mvd[list][n.blk];
      int value = std::abs(component ? int(m.y) : int(m.x));
      if (component && mbaff_ && !mb_field_ && n.mb->field) value *= 2;
      if (component && mbaff_ && mb_field_ && !n.mb->field) value /= 2;
      return value;
    };
    int sum = magnitude(luma_neighbor(blk, true)) + magnitude(luma_neighbor(blk, false));
    unsigned base = component ? 47 : 40;
    unsigned inc = sum < 3 ? 0 : (sum > 32 ? 2 : 1);
    if (!decision(base + inc)) return 0;
    int prefix = 1;
    while (prefix < 9 && decision(base + unsigned(std::min(prefix + 2, 6)))) prefix++;
    int value = prefix;
    if (prefix >= 9) {
      unsigned k = 3;
      while (bypass()) {
        value += 1 << k;
        if (++k > 24) throw SyntaxError("mvd suffix too long");
      }
      while (k-- > 0) value += bypass() << k;
    }
    v = bypass() ? -value : value;
  }
  // Check the range of 7.4.5.1. The level limits the vector mvp + mvd, not the mvd.
  if (v < kMvdMin || v > kMvdMax) throw SyntaxError("mvd out of range");
  return v;
}

unsigned MacroblockDecoder::read_cbp(bool intra_nxn) {
  element_ = "coded_block_pattern";
  bool mono = sps_.chroma_format_idc == 0;
  if (!cabac_) {
    unsigned code = bits_.ue_max(mono ? 15 : 47, "coded_block_pattern");
    return mono ? (intra_nxn ? kCbpIntraMono[code] : kCbpInterMono[code])
                : (intra_nxn ? kCbpIntra[code] : kCbpInter[code]);
  }

  // Luma prefix, one bin per 8x8 block
  int a = neighbor_mb(-1, 0);
  int b = neighbor_mb(0, -1);
  unsigned luma = 0;
  for (unsigned b8 = 0; b8 < 4; b8++) {
    unsigned condition[2];
    for (unsigned k = 0; k < 2; k++) {
      bool left = k == 0;
      bool inside = left ? (b8 & 1) != 0 : (b8 & 2) != 0;
      if (inside) {
        unsigned n8 = left ? b8 - 1 : b8 - 2;
        condition[k] = ((luma >> n8) & 1) ? 0 : 1;
        continue;
      }
      Location at = locate(int(b8 & 1) * 8 - (left ? 1 : 0), int(b8 >> 1) * 8 - (left ? 0 : 1), 16, 16);
      int addr = at.addr;
      unsigned n8 = unsigned(at.y / 8) * 2 + unsigned(at.x / 8);
      if (addr < 0 || mbs_[addr].pcm)
        condition[k] = 0;
      else if (!mbs_[addr].skip && ((mbs_[addr].cbp >> n8) & 1))
        condition[k] = 0;
      else
        condition[k] = 1;
    }
    luma |= decision(73 + condition[0] + 2 * condition[1]) << b8;
  }

  // Chroma suffix
  unsigned chroma = 0;
  if (!mono) {
    auto condition = [&](int addr, unsigned bin) {
      if (addr < 0) return 0u;
      const MbInfo& n = mbs_[addr];
      if (n.pcm) return 1u;
      if (n.skip) return 0u;
      return bin == 0 ? unsigned((n.cbp >> 4) != 0) : unsigned((n.cbp >> 4) == 2);
    };
    if (decision(77 + condition(a, 0) + 2 * condition(b, 0)))
      chroma = 1 + decision(77 + 4 + condition(a, 1) + 2 * condition(b, 1));
  }
  return luma | (chroma << 4);
}

int MacroblockDecoder::read_qp_delta() {
  element_ = "mb_qp_delta";
  int v;
  if (!cabac_) {
    v = bits_.se();
  } else if (!decision(60 + (prev_qp_delta_nonzero_ ? 1 : 0))) {
    v = 0;
  } else {
    unsigned k = 1;
    unsigned ctx = 62;
    while (decision(ctx)) {
      k++;
      ctx = 63;
      if (k > 104) throw SyntaxError("mb_qp_delta out of range");
    }
    v = (k & 1) ? int((k + 1) / 2) : -int(k / 2);
  }
  if (v < -26 || v > 25) throw SyntaxError("mb_qp_delta out of range");
  return v;
}

bool MacroblockDecoder::read_t8x8() {
  element_ = "transform_size_8x8_flag";
  if (!cabac_) return bits_.u(1) != 0;
  int a = neighbor_mb(-1, 0);
  int b = neighbor_mb(0, -1);
  unsigned inc = unsigned(a >= 0 && mbs_[a].transform_8x8) + unsigned(b >= 0 && mbs_[b].transform_8x8);
  return decision(399 + inc) != 0;
}

unsigned MacroblockDecoder::read_chroma_mode() {
  element_ = "intra_chroma_pred_mode";
  if (!cabac_) return bits_.ue_max(3, "intra_chroma_pred_mode");
  auto condition = [&](int addr) {
    if (addr < 0) return 0u;
    const MbInfo& n = mbs_[addr];
    return unsigned(n.intra && !n.pcm && n.chroma_mode != 0);
  };
  unsigned inc = condition(neighbor_mb(-1, 0)) + condition(neighbor_mb(0, -1));
  if (!decision(64 + inc)) return 0;
  if (!decision(67)) return 1;
  return decision(67) ? 3 : 2;
}

// condTermFlagN of coded_block_flag, 9.3.3.1.1.9
unsigned MacroblockDecoder::coded_block_condition(unsigned cat, unsigned plane, unsigned blk, bool left) const {
  BlockRef n{nullptr, 0};
  if (cat == CAT_LUMA_DC || cat == CAT_CHROMA_DC) {
    int addr = neighbor_mb(left ? -1 : 0, left ? 0 : -1);
    n.mb = addr >= 0 ? &mbs_[addr] : nullptr;
  } else if (cat == CAT_CHROMA_AC) {
    n = chroma_neighbor(blk, left);
  } else {
    n = luma_neighbor(blk, left);
  }
  if (!n.mb) return info_.intra ? 1 : 0;
  const MbInfo& m = *n.mb;
  if (m.pcm) return 1;
  if (m.skip) return 0;
  switch (cat) {
    case CAT_LUMA_DC:
      return m.intra16 ? unsigned(m.cbf_luma_dc) : 0;
    case CAT_LUMA_AC:
    case CAT_LUMA_4X4:
      if (!((m.cbp >> (n.blk >> 2)) & 1)) return 0;
      return m.transform_8x8 ? 1 : unsigned(m.cbf_luma[n.blk]);
    case CAT_CHROMA_DC:
      return (m.cbp >> 4) != 0 ? unsigned(m.cbf_chroma_dc[plane]) : 0;
    default:
      return (m.cbp >> 4) == 2 ? unsigned(m.cbf_chroma_ac[plane][n.blk]) : 0;
  }
}

// residual_block_cabac, 7.3.5.3.3; returns the number of nonzero levels
unsigned MacroblockDecoder::cabac_residual(unsigned cat, unsigned plane, unsigned blk, unsigned max_coeff, int* levels) {
  struct Count {
    const CabacEngine& engine;
    uint64_t& total;
    uint64_t start;
    ~Count() { total += engine.bins() - start; }
  } count_bins{engine_, residual_bins_, engine_.bins()};
  for (unsigned i = 0; i < max_coeff; i++) levels[i] = 0;
  if (max_coeff != 64) {
    unsigned inc = coded_block_condition(cat, plane, blk, true) + 2 * coded_block_condition(cat, plane, blk, false);
    element_ = "coded_block_flag";
    if (!decision(85 + kCbfCatOffset[cat] + inc)) return 0;
  }

  // Significance map
  bool significant[64] = {};
  unsigned count = max_coeff;
  unsigned sig_base;
  unsigned last_base;
  if (cat == CAT_LUMA_8X8) {
    sig_base = field_ ? 436 : 402;
    last_base = field_ ? 451 : 417;
  } else {
    sig_base = (field_ ? 277 : 105) + kSigCatOffset[cat];
    last_base = (field_ ? 338 : 166) + kSigCatOffset[cat];
  }
  bool ended = false;
  for (unsigned i = 0; i + 1 < count; i++) {
    unsigned sig_inc = i;
    unsigned last_inc = i;
    if (cat == CAT_CHROMA_DC) sig_inc = last_inc = std::min(i, 2u);
    if (cat == CAT_LUMA_8X8) {
      sig_inc = kSig8x8[field_ ? 1 : 0][i];
      last_inc = kLast8x8[i];
    }
    element_ = "significant_coeff_flag";
    if (decision(sig_base + sig_inc)) {
      significant[i] = true;
      element_ = "last_significant_coeff_flag";
      if (decision(last_base + last_inc)) {
        count = i + 1;
        ended = true;
        break;
      }
    }
  }
  if (!ended) significant[count - 1] = true;

  // Levels, last coefficient first
  unsigned abs_base = cat == CAT_LUMA_8X8 ? 426 : 227 + kAbsCatOffset[cat];
  unsigned greater = 0;
  unsigned equal = 0;
  unsigned total = 0;
  for (int i = int(count) - 1; i >= 0; i--) {
    if (!significant[i]) continue;
    unsigned inc = greater != 0 ? 0 : std::min(4u, 1 + equal);
    int value = 0;
    element_ = "coeff_abs_level_minus1";
    if (decision(abs_base + inc)) {
      value = 1;
      unsigned ctx = abs_base + 5 + std::min(4u - (cat == CAT_CHROMA_DC ? 1u : 0u), greater);
      while (value < 14 && decision(ctx)) value++;
      if (value >= 14) {
        unsigned k = 0;
        while (bypass()) {
          value += 1 << k;
          if (++k > 24) throw SyntaxError("coeff_abs_level_minus1 suffix too long");
        }
        while (k-- > 0) value += bypass() << k;
      }
    }
    int level = value + 1;
    if (level > 32768) throw SyntaxError("coefficient level out of range");
    element_ = "coeff_sign_flag";
    levels[i] = bypass() ? -level : level;
    if (level == 1)
      equal++;
    else
      greater++;
    total++;
  }
  if (engine_.overrun()) throw SyntaxError("read past the end of the slice data");
  return total;
}

// nC for a luma block, 9.2.1
int MacroblockDecoder::luma_nc(unsigned blk) const {
  BlockRef left = luma_neighbor(blk, true);
  BlockRef up = luma_neighbor(blk, false);
  int a = left.mb ? left.mb->total_coeff[left.blk] : 0;
  int b = up.mb ? up.mb->total_coeff[up.blk] : 0;
  if (left.mb && up.mb) return (a + b + 1) >> 1;
  if (left.mb) return a;
  if (up.mb) return b;
  return 0;
}

int MacroblockDecoder::chroma_nc(unsigned plane, unsigned blk) const {
  BlockRef left = chroma_neighbor(blk, true);
  BlockRef up = chroma_neighbor(blk, false);
  int a = left.mb ? left.mb->chroma_total_coeff[plane][left.blk] : 0;
  int b = up.mb ? up.mb->chroma_total_coeff[plane][up.blk] : 0;
  if (left.mb && up.mb) return (a + b + 1) >> 1;
  if (left.mb) return a;
  if (up.mb) return b;
  return 0;
}

// residual_block_cavlc, 7.3.5.3.2 and 9.2; returns TotalCoeff
unsigned MacroblockDecoder::residual_block(int nc, unsigned start, unsigned end, unsigned max_coeff, int* levels) {
  for (unsigned i = 0; i < max_coeff; i++) levels[i] = 0;

  // coeff_token
  const Code* table;
  unsigned entries;
  if (nc == -1) {
    table = kCoeffTokenChromaDc;
    entries = 5 * 4;
  } else {
    table = kCoeffToken[nc < 2 ? 0 : (nc < 4 ? 1 : (nc < 8 ? 2 : 3))];
    entries = 17 * 4;
  }
  unsigned total = 0;
  unsigned trailing = 0;
  {
    unsigned code = 0;
    unsigned length = 0;
    bool found = false;
    while (!found) {
      code = (code << 1) | bits_.u(1);
      length++;
      if (length > 16) throw SyntaxError("invalid coeff_token");
      for (unsigned i = 0; i < entries; i++)
        if (table[i].length == length && table[i].bits == code) {
          total = i / 4;
          trailing = i % 4;
          found = true;
          break;
        }
    }
  }
  if (total > max_coeff) throw SyntaxError("TotalCoeff above maxNumCoeff");
  if (total == 0) return 0;

  // Levels
  int level_val[16];
  unsigned suffix_length = (total > 10 && trailing < 3) ? 1 : 0;
  for (unsigned i = 0; i < total; i++) {
    if (i < trailing) {
      level_val[i] = bits_.u(1) ? -1 : 1;
      continue;
    }
    unsigned prefix = 0;
    while (bits_.u(1) == 0) {
      if (++prefix > 17) throw SyntaxError("level_prefix out of range");
    }
    int level_code = int(std::min(15u, prefix) << suffix_length);
    if (suffix_length > 0 || prefix >= 14) {
      unsigned size = suffix_length;
      if (prefix == 14 && suffix_length == 0) size = 4;
      if (prefix >= 15) size = prefix - 3;
      if (size > 0) level_code += int(bits_.u(size));
    }
    if (prefix >= 15 && suffix_length == 0) level_code += 15;
    if (prefix >= 16) level_code += (1 << (prefix - 3)) - 4096;
    if (i == trailing && trailing < 3) level_code += 2;
    level_val[i] = (level_code % 2 == 0) ? (level_code + 2) >> 1 : (-level_code - 1) >> 1;
    if (level_val[i] < -32768 || level_val[i] > 32767) throw SyntaxError("coefficient level out of range");
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(level_val[i]) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  // total_zeros and run_before
  unsigned zeros_left = 0;
  if (total < end - start + 1) {
    const Code* tz;
    unsigned count;
    if (max_coeff == 4) {
      tz = kTotalZerosChromaDc[total - 1];
      count = 4 - total + 1;
    } else {
      tz = kTotalZeros[total - 1];
      count = 16 - total + 1;
    }
    unsigned code = 0;
    unsigned length = 0;
    bool found = false;
    while (!found) {
      code = (code << 1) | bits_.u(1);
      length++;
      if (length > 9) throw SyntaxError("invalid total_zeros");
      for (unsigned i = 0; i < count; i++)
        if (tz[i].length == length && tz[i].bits == code) {
          zeros_left = i;
          found = true;
          break;
        }
    }
    if (zeros_left > end - start + 1 - total) throw SyntaxError("total_zeros out of range");
  }
  unsigned run_val[16];
  for (unsigned i = 0; i + 1 < total; i++) {
    run_val[i] = 0;
    if (zeros_left > 0) {
      const Code* rb = kRunBefore[std::min(zeros_left, 7u) - 1];
      unsigned count = zeros_left >= 7 ? 15 : zeros_left + 1;
      unsigned code = 0;
      unsigned length = 0;
      bool found = false;
      while (!found) {
        code = (code << 1) | bits_.u(1);
        length++;
        if (length > 11) throw SyntaxError("invalid run_before");
        for (unsigned k = 0; k < count; k++)
          if (rb[k].length == length && rb[k].bits == code) {
            run_val[i] = k;
            found = true;
            break;
          }
      }
      if (run_val[i] > zeros_left) throw SyntaxError("run_before out of range");
    }
    zeros_left -= run_val[i];
  }
  run_val[total - 1] = zeros_left;
  int coeff_num = -1;
  for (int i = int(total) - 1; i >= 0; i--) {
    coeff_num += int(run_val[i]) + 1;
    levels[start + unsigned(coeff_num)] = level_val[i];
  }
  return total;
}

void MacroblockDecoder::add_coefs(unsigned block, const int* levels, unsigned count, const uint8_t* positions) {
  for (unsigned i = 0; i < count; i++)
    if (levels[i] != 0) rec_.coefs.push_back(CoefPair{positions[i], uint8_t(block), int16_t(levels[i])});
}

// residual( 0, 15 ) for 4:2:0 and 4:0:0, 7.3.5.3
void MacroblockDecoder::residual(bool intra16) {
  unsigned cbp_luma = rec_.cbp & 15;
  unsigned cbp_chroma = rec_.cbp >> 4;
  int levels[64];

  // Intra 16x16 DC
  if (intra16) {
    unsigned total = cabac_ ? cabac_residual(CAT_LUMA_DC, 0, 0, 16, levels) : residual_block(luma_nc(0), 0, 15, 16, levels);
    info_.cbf_luma_dc = total != 0;
    add_coefs(BLK_LUMA_DC, levels, 16, scan4_);
  }

  // Luma blocks
  uint8_t ac_positions[15];
  for (unsigned i = 0; i < 15; i++) ac_positions[i] = scan4_[i + 1];
  for (unsigned b8 = 0; b8 < 4; b8++) {
    if (!(cbp_luma & (1u << b8))) continue;
    if (rec_.transform_8x8) {
      int merged[64] = {};
      if (cabac_) {
        cabac_residual(CAT_LUMA_8X8, 0, b8 * 4, 64, merged);
      } else {
        for (unsigned k = 0; k < 4; k++) {
          unsigned blk = b8 * 4 + k;
          unsigned total = residual_block(luma_nc(blk), 0, 15, 16, levels);
          info_.total_coeff[blk] = uint8_t(total);
          for (unsigned i = 0; i < 16; i++) merged[4 * i + k] = levels[i];
        }
      }
      add_coefs(b8 * 4, merged, 64, scan8_);
      bool any = false;
      for (int v : merged) any = any || v != 0;
      if (any) rec_.nonzero |= uint16_t(0xF << (b8 * 4));
      for (unsigned k = 0; k < 4; k++) info_.cbf_luma[b8 * 4 + k] = true;
      continue;
    }
    for (unsigned k = 0; k < 4; k++) {
      unsigned blk = b8 * 4 + k;
      unsigned total;
      if (intra16) {
        total = cabac_ ? cabac_residual(CAT_LUMA_AC, 0, blk, 15, levels) : residual_block(luma_nc(blk), 0, 14, 15, levels);
        add_coefs(blk, levels, 15, ac_positions);
      } else {
        total = cabac_ ? cabac_residual(CAT_LUMA_4X4, 0, blk, 16, levels) : residual_block(luma_nc(blk), 0, 15, 16, levels);
        add_coefs(blk, levels, 16, scan4_);
      }
      info_.total_coeff[blk] = uint8_t(total);
      info_.cbf_luma[blk] = total != 0;
      if (total) rec_.nonzero |= uint16_t(1u << blk);
    }
  }

  // Chroma
  if (sps_.chroma_format_idc == 0) return;
  static const uint8_t dc_positions[4] = {0, 1, 2, 3};
  if (cbp_chroma & 3)
    for (unsigned plane = 0; plane < 2; plane++) {
      unsigned total = cabac_ ? cabac_residual(CAT_CHROMA_DC, plane, 0, 4, levels) : residual_block(-1, 0, 3, 4, levels);
      info_.cbf_chroma_dc[plane] = total != 0;
      add_coefs(plane ? BLK_CR_DC : BLK_CB_DC, levels, 4, dc_positions);
    }
  if (cbp_chroma & 2)
    for (unsigned plane = 0; plane < 2; plane++)
      for (unsigned blk = 0; blk < 4; blk++) {
        unsigned total = cabac_ ? cabac_residual(CAT_CHROMA_AC, plane, blk, 15, levels)
                                : residual_block(chroma_nc(plane, blk), 0, 14, 15, levels);
        info_.chroma_total_coeff[plane][blk] = uint8_t(total);
        info_.cbf_chroma_ac[plane][blk] = total != 0;
        add_coefs((plane ? BLK_CR_AC : BLK_CB_AC) + blk, levels, 15, ac_positions);
      }
}

// A mode that predicts from a neighbour that is not available cannot come from a legal stream,
// so it ends the slice like a value out of range
void MacroblockDecoder::check_intra_neighbors(bool intra16) {
  auto available = [&](int dx, int dy) {
    int addr = neighbor_mb(dx, dy);
    return addr >= 0 && (!pps_.constrained_intra_pred || mbs_[addr].intra);
  };
  bool left = available(-1, 0);
  bool top = available(0, -1);
  bool top_left = available(-1, -1);

  // Neighbours a mode reads: bit 0 left, bit 1 top, bit 2 top-left
  static const uint8_t kNxN[9] = {2, 1, 0, 2, 7, 7, 7, 2, 1};
  static const uint8_t k16x16[4] = {2, 1, 0, 7};
  static const uint8_t kChroma[4] = {0, 1, 2, 7};
  auto check = [](unsigned needs, bool l, bool t, bool tl) {
    if (((needs & 1) && !l) || ((needs & 2) && !t) || ((needs & 4) && !tl))
      throw SyntaxError("intra prediction mode needs a neighbour that is not available");
  };
  if (sps_.chroma_format_idc != 0) check(kChroma[rec_.intra_chroma_mode & 3], left, top, top_left);
  if (intra16) {
    check(k16x16[rec_.intra16_mode & 3], left, top, top_left);
    return;
  }
  unsigned step = rec_.transform_8x8 ? 4 : 1;
  for (unsigned blk = 0; blk < 16; blk += step) {
    unsigned x = block_x(blk);
    unsigned y = block_y(blk);
    bool block_left = x > 0 || left;
    bool block_top = y > 0 || top;
    bool block_top_left = (x > 0 && y > 0) || (x == 0 && y > 0 ? left : (y == 0 && x > 0 ? top : top_left));
    check(kNxN[info_.intra_modes[blk] % 9], block_left, block_top, block_top_left);
  }
}

// Intra4x4PredMode and Intra8x8PredMode, 8.3.1.1 and 8.3.2.1
void MacroblockDecoder::intra_modes_nxn(const std::array<bool, 16>& prev, const std::array<uint8_t, 16>& rem,
                                        bool t8x8) {
  unsigned step = t8x8 ? 4 : 1;
  for (unsigned blk = 0; blk < 16; blk += step) {
    int mode[2];
    bool dc_only = false;
    for (unsigned k = 0; k < 2; k++) {
      BlockRef n = luma_neighbor(blk, k == 0);
      if (!n.mb) {
        dc_only = true;
        mode[k] = 2;
        continue;
      }
      if (n.mb == &info_) {
        mode[k] = info_.intra_modes[n.blk];
        continue;
      }
      if (!n.mb->intra && pps_.constrained_intra_pred) dc_only = true;
      mode[k] = n.mb->intra_nxn ? n.mb->intra_modes[n.blk] : 2;
    }
    int predicted = dc_only ? 2 : std::min(mode[0], mode[1]);
    unsigned i = t8x8 ? blk / 4 : blk;
    int result = prev[i] ? predicted : (rem[i] < predicted ? rem[i] : rem[i] + 1);
    for (unsigned k = 0; k < step; k++) info_.intra_modes[blk + k] = uint8_t(result);
  }
  rec_.intra_modes = info_.intra_modes;
}

void MacroblockDecoder::inter_pred(const InterType& type) {
  unsigned parts = type.part == PART_16X16 ? 1 : 2;
  unsigned refs[2] = {field_refs(0), field_refs(1)};
  static const uint8_t first_block[3][2] = {{0, 0}, {0, 8}, {0, 4}};
  static const uint8_t part_blocks[3][2][16] = {
      {{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}, {}},
      {{0, 1, 2, 3, 4, 5, 6, 7}, {8, 9, 10, 11, 12, 13, 14, 15}},
      {{0, 1, 2, 3, 8, 9, 10, 11}, {4, 5, 6, 7, 12, 13, 14, 15}}};
  unsigned block_count = type.part == PART_16X16 ? 16 : 8;

  // Reference indices, list 0 then list 1
  unsigned ref_idx[2][2] = {{0, 0}, {0, 0}};
  for (unsigned list = 0; list < 2; list++)
    for (unsigned p = 0; p < parts; p++) {
      if (!uses_list(type.pred[p], list)) continue;
      if (refs[list] > 1) ref_idx[list][p] = read_ref_idx(list, first_block[type.part][p], refs[list]);
      fill_motion(list, part_blocks[type.part][p], block_count, int(ref_idx[list][p]), Mv{});
    }

  // Motion vector differences
  for (unsigned list = 0; list < 2; list++)
    for (unsigned p = 0; p < parts; p++)
      if (uses_list(type.pred[p], list)) {
        unsigned blk = first_block[type.part][p];
        int x = read_mvd(list, 0, blk);
        int y = read_mvd(list, 1, blk);
        Mv mvd{int16_t(x), int16_t(y)};
        rec_.mvd[list][blk] = mvd;
        fill_motion(list, part_blocks[type.part][p], block_count, int(ref_idx[list][p]), mvd);
      }

  // Reference index per 8x8 block
  for (unsigned list = 0; list < 2; list++)
    for (unsigned b8 = 0; b8 < 4; b8++) {
      unsigned p = 0;
      if (type.part == PART_16X8) p = b8 >> 1;
      if (type.part == PART_8X16) p = b8 & 1;
      rec_.ref_idx[list][b8] = uses_list(type.pred[p], list) ? uint8_t(ref_idx[list][p]) : 0;
    }
  rec_.part_pred[0] = type.pred[0];
  rec_.part_pred[1] = parts == 2 ? type.pred[1] : 0;
}

void MacroblockDecoder::sub_mb_pred(bool ref0) {
  bool b_slice = header_.slice_type == 1;
  for (unsigned i = 0; i < 4; i++) {
    unsigned type = read_sub_mb_type();
    const SubType& s = b_slice ? kBSub[type] : kPSub[type];
    rec_.sub_part[i] = s.part;
    rec_.sub_pred[i] = s.pred;
    if (s.pred == PRED_DIRECT)
      for (unsigned k = 0; k < 4; k++) info_.direct[i * 4 + k] = true;
  }
  static const uint8_t quarter[4] = {0, 1, 2, 3};
  unsigned refs[2] = {field_refs(0), field_refs(1)};
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 4; i++) {
      rec_.ref_idx[list][i] = 0;
      if (rec_.sub_pred[i] == PRED_DIRECT || !uses_list(rec_.sub_pred[i], list)) continue;
      unsigned v = 0;
      if (refs[list] > 1 && !ref0) v = read_ref_idx(list, i * 4, refs[list]);
      rec_.ref_idx[list][i] = uint8_t(v);
      uint8_t blocks[4];
      for (unsigned k = 0; k < 4; k++) blocks[k] = uint8_t(i * 4 + quarter[k]);
      fill_motion(list, blocks, 4, int(v), Mv{});
    }

  // Sub-partition blocks: [sub_part][sub-partition][block]
  static const uint8_t sub_blocks[4][4][2] = {{{0, 1}}, {{0, 1}, {2, 3}}, {{0, 2}, {1, 3}}, {{0}, {1}, {2}, {3}}};
  static const uint8_t sub_block_count[4] = {4, 2, 2, 1};
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 4; i++) {
      if (rec_.sub_pred[i] == PRED_DIRECT || !uses_list(rec_.sub_pred[i], list)) continue;
      unsigned part = rec_.sub_part[i];
      for (unsigned k = 0; k < kSubCount[part]; k++) {
        unsigned blk = i * 4 + kSubFirst[part][k];
        int x = read_mvd(list, 0, blk);
        int y = read_mvd(list, 1, blk);
        Mv mvd{int16_t(x), int16_t(y)};
        rec_.mvd[list][blk] = mvd;
        uint8_t blocks[4];
        unsigned count = sub_block_count[part];
        if (part == SUB_8X8) {
          for (unsigned q = 0; q < 4; q++) blocks[q] = uint8_t(i * 4 + q);
        } else {
          for (unsigned q = 0; q < count; q++) blocks[q] = uint8_t(i * 4 + sub_blocks[part][k][q]);
        }
        fill_motion(list, blocks, count, rec_.ref_idx[list][i], mvd);
      }
    }
}

void MacroblockDecoder::begin_mb(unsigned addr) {
  addr_ = addr;
  rec_ = MbRec{};
  info_ = MbInfo{};
  rec_.mb_addr = uint16_t(addr);
  rec_.mb_x = uint8_t(addr % context_.width_mbs);
  rec_.mb_y = uint8_t(addr / context_.width_mbs);
  if (mbaff_) {
    rec_.mb_x = uint8_t((addr / 2) % context_.width_mbs);
    rec_.mb_y = uint8_t((addr / 2) / context_.width_mbs * 2 + (addr & 1));
    info_.field = mb_field_;
  }
  rec_.field = field_;
  rec_.emap = EMAP_DECODED;
  for (auto& list : info_.ref_idx) list.fill(-1);
}

void MacroblockDecoder::finish(const std::function<void(const MbRec&, const std::string&)>& emit,
                               const char* type_name) {
  rec_.qp = uint8_t(qp_);

  // Error map from the reference entries the macroblock uses
  if (rec_.mb_class == MB_INTER || rec_.mb_class == MB_P_SKIP) {
    uint8_t worst = EMAP_DECODED;
    for (unsigned list = 0; list < 2; list++)
      for (unsigned b8 = 0; b8 < 4; b8++) {
        unsigned pred = rec_.part == PART_8X8 ? rec_.sub_pred[b8]
                                              : rec_.part_pred[rec_.part == PART_16X8 ? b8 >> 1
                                                                                      : (rec_.part == PART_8X16 ? b8 & 1 : 0)];
        if (rec_.mb_class == MB_P_SKIP) pred = PRED_L0;
        if (pred == PRED_DIRECT || !uses_list(pred, list)) continue;
        uint8_t e = context_.ref_emap[list][rec_.ref_idx[list][b8] >> (mb_field_ ? 1 : 0)];
        if (e == EMAP_SUBSTITUTED || (e == EMAP_ERROR_REF && worst == EMAP_DECODED)) worst = e;
      }
    rec_.emap = worst;
  }

  info_.decoded = true;
  info_.slice = context_.slice_index;
  info_.transform_8x8 = rec_.transform_8x8;
  info_.cbp = rec_.cbp;
  info_.chroma_mode = rec_.intra_chroma_mode;
  mbs_[addr_] = info_;

  // Syntax line
  std::ostringstream line;
  line << "mb=" << rec_.mb_addr << " x=" << unsigned(rec_.mb_x) << " y=" << unsigned(rec_.mb_y) << " type=" << type_name
       << " class=" << unsigned(rec_.mb_class) << " qp=" << unsigned(rec_.qp) << " cbp=" << unsigned(rec_.cbp)
       << " t8x8=" << rec_.transform_8x8;
  if (mbaff_) line << " field=" << unsigned(rec_.field);
  char hex[16];
  std::snprintf(hex, sizeof hex, "%04x", rec_.nonzero);
  line << " nz=" << hex;
  if (info_.intra) {
    line << " i16=" << unsigned(rec_.intra16_mode) << " ichroma=" << unsigned(rec_.intra_chroma_mode) << " imodes=";
    for (unsigned i = 0; i < 16; i++) line << unsigned(rec_.intra_modes[i]);
  }
  if (rec_.mb_class == MB_INTER) {
    line << " part=" << unsigned(rec_.part) << " pred=" << unsigned(rec_.part_pred[0]) << unsigned(rec_.part_pred[1])
         << " sub=";
    for (unsigned i = 0; i < 4; i++) line << unsigned(rec_.sub_part[i]) << unsigned(rec_.sub_pred[i]);
    line << " ref=";
    for (unsigned list = 0; list < 2; list++)
      for (unsigned i = 0; i < 4; i++) line << (i || list ? "," : "") << unsigned(rec_.ref_idx[list][i]);
    for (unsigned list = 0; list < 2; list++)
      for (unsigned i = 0; i < 16; i++)
        if (rec_.mvd[list][i].x || rec_.mvd[list][i].y)
          line << " mvd" << list << "[" << i << "]=" << rec_.mvd[list][i].x << "," << rec_.mvd[list][i].y;
  }
  line << " coefs=" << rec_.coefs.size();
  for (const CoefPair& c : rec_.coefs) line << " " << unsigned(c.block) << ":" << unsigned(c.position) << "=" << c.level;

  // Hold a skipped top macroblock until its pair's field flag is known
  if (mbaff_ && (addr_ & 1) == 0 && info_.skip) {
    holding_top_ = true;
    held_rec_ = rec_;
    held_line_ = line.str();
    return;
  }
  if (holding_top_) release_top(emit);
  emit(rec_, line.str());
  emitted_++;
}

// Emit the held top macroblock with the field flag of its bottom macroblock
void MacroblockDecoder::release_top(const std::function<void(const MbRec&, const std::string&)>& emit) {
  holding_top_ = false;
  bool field = mbs_[held_rec_.mb_addr].field;
  held_rec_.field = field;
  std::size_t at = held_line_.find(" field=");
  if (at != std::string::npos) held_line_[at + 7] = field ? '1' : '0';
  emit(held_rec_, held_line_);
  emitted_++;
}

void MacroblockDecoder::skip_mb() {
  info_.skip = true;
  rec_.mb_class = header_.slice_type == 1 ? MB_B_SKIP : MB_P_SKIP;
  if (header_.slice_type == 1) {
    info_.direct16 = true;
    info_.direct.fill(true);
  }
  prev_qp_delta_nonzero_ = false;
}

void MacroblockDecoder::macroblock_layer() {
  unsigned slice_type = header_.slice_type;
  unsigned mb_type = read_mb_type();
  unsigned intra_type = 0;
  bool intra = false;
  const InterType* inter = nullptr;
  if (slice_type == 0) {
    if (mb_type >= 5) {
      intra = true;
      intra_type = mb_type - 5;
    } else {
      inter = &kPTypes[mb_type];
    }
  } else if (slice_type == 1) {
    if (mb_type >= 23) {
      intra = true;
      intra_type = mb_type - 23;
    } else {
      inter = &kBTypes[mb_type];
    }
  } else {
    intra = true;
    intra_type = mb_type;
  }
  info_.intra = intra;
  static const char* const kIntraNames[3] = {"I_NxN", "I_16x16", "I_PCM"};
  const char* name = inter ? inter->name : kIntraNames[intra_type == 0 ? 0 : (intra_type == 25 ? 2 : 1)];
  finish_name_ = name;

  // I_PCM; CABAC restarts its engine after the samples
  if (intra && intra_type == 25) {
    if (cabac_) bits_.seek(engine_.bit_position());
    while (!bits_.byte_aligned())
      if (bits_.u(1) != 0) throw SyntaxError("pcm_alignment_zero_bit is not zero");
    unsigned samples = sps_.chroma_format_idc == 0 ? 256 : 384;
    for (unsigned i = 0; i < samples; i++) rec_.pcm[i] = uint8_t(bits_.u(8));
    if (cabac_) start_engine(bits_.position());
    rec_.mb_class = MB_IPCM;
    info_.pcm = true;
    info_.total_coeff.fill(16);
    for (auto& plane : info_.chroma_total_coeff) plane.fill(16);
    prev_qp_delta_nonzero_ = false;
    return;
  }

  bool intra16 = intra && intra_type != 0;
  bool no_sub_below_8x8 = true;
  bool b_direct16 = inter && slice_type == 1 && mb_type == 0;
  if (intra16) {
    rec_.mb_class = MB_I16X16;
    rec_.intra16_mode = uint8_t((intra_type - 1) % 4);
    rec_.cbp = uint8_t((((intra_type - 1) / 4) % 3) << 4 | (intra_type >= 13 ? 15 : 0));
    info_.intra16 = true;
  }

  if (inter && inter->part == PART_8X8 && !b_direct16) {
    rec_.mb_class = MB_INTER;
    rec_.part = PART_8X8;
    sub_mb_pred(slice_type == 0 && mb_type == 4);
    for (unsigned i = 0; i < 4; i++) {
      if (rec_.sub_pred[i] == PRED_DIRECT) {
        if (!sps_.direct_8x8_inference) no_sub_below_8x8 = false;
      } else if (rec_.sub_part[i] != SUB_8X8) {
        no_sub_below_8x8 = false;
      }
    }
  } else if (intra) {
    std::array<bool, 16> prev{};
    std::array<uint8_t, 16> rem{};
    if (!intra16) {
      if (pps_.transform_8x8_mode) rec_.transform_8x8 = read_t8x8();
      unsigned count = rec_.transform_8x8 ? 4 : 16;
      for (unsigned i = 0; i < count; i++) {
        if (cabac_) {
          element_ = "prev_intra_pred_mode_flag";
          prev[i] = decision(68) != 0;
          element_ = "rem_intra_pred_mode";
          if (!prev[i]) rem[i] = uint8_t(decision(69) | (decision(69) << 1) | (decision(69) << 2));
        } else {
          prev[i] = bits_.u(1);
          if (!prev[i]) rem[i] = uint8_t(bits_.u(3));
        }
      }
    }
    if (sps_.chroma_format_idc != 0) rec_.intra_chroma_mode = uint8_t(read_chroma_mode());
    if (!intra16) {
      rec_.mb_class = rec_.transform_8x8 ? MB_I8X8 : MB_I4X4;
      info_.intra_nxn = true;
      intra_modes_nxn(prev, rem, rec_.transform_8x8);
    }
    check_intra_neighbors(intra16);
  } else if (b_direct16) {
    rec_.mb_class = MB_B_DIRECT;
    info_.direct16 = true;
    info_.direct.fill(true);
  } else {
    rec_.mb_class = MB_INTER;
    rec_.part = inter->part;
    inter_pred(*inter);
  }

  // coded_block_pattern and transform_size_8x8_flag
  if (!intra16) {
    rec_.cbp = uint8_t(read_cbp(intra));
    info_.cbp = rec_.cbp;
    if ((rec_.cbp & 15) && pps_.transform_8x8_mode && !intra && no_sub_below_8x8 &&
        (!b_direct16 || sps_.direct_8x8_inference))
      rec_.transform_8x8 = read_t8x8();
  }
  info_.transform_8x8 = rec_.transform_8x8;
  info_.cbp = rec_.cbp;

  // mb_qp_delta and residual
  if ((rec_.cbp & 15) || (rec_.cbp >> 4) || intra16) {
    int delta = read_qp_delta();
    prev_qp_delta_nonzero_ = delta != 0;
    qp_ = (qp_ + delta + 52) % 52;
    residual(intra16);
  } else {
    prev_qp_delta_nonzero_ = false;
  }
}

SliceOutcome MacroblockDecoder::run(const NalUnit& nal,
                                    const std::function<void(const MbRec&, const std::string&)>& emit) {
  SliceOutcome outcome;
  outcome.first_mb = header_.first_mb;
  unsigned pic_mbs = context_.width_mbs * context_.height_mbs;
  unsigned addr = header_.first_mb;
  try {
    bits_.seek(header_.data_bit_offset);
    bits_.set_ue_limit(16);
    cabac_ = pps_.entropy_coding_mode;
    if (cabac_) {
      // cabac_alignment_one_bit, then the engine over the whole RBSP
      while (!bits_.byte_aligned())
        if (bits_.u(1) != 1) throw SyntaxError("cabac_alignment_one_bit is not one");
      // The engine may read the rbsp_stop_one_bit once, and nothing beyond it
      engine_.set_data(nal.rbsp.data(), nal.rbsp.size());
      engine_.set_limit(nal.rbsp_bits + 1);
      if (context_.bins)
        engine_.trace = [this](char kind, unsigned ctx_idx, int bin) { context_.bins(kind, ctx_idx, bin, element_); };
      engine_.init_contexts(int(header_.slice_type), int(header_.cabac_init_idc), header_.slice_qp);
      start_engine(bits_.position());
      bits_ = BitReader(nal.rbsp.data(), nal.rbsp_bits);
    }
    if (header_.mbaff(sps_)) {
      mbaff_ = true;
      return run_mbaff(emit);
    }
    // A slice that continues past the next slice's first macroblock is bad
    auto check_end = [&]() {
      if (context_.end_mb_valid && addr >= context_.end_mb) throw SyntaxError("slice runs into the next slice");
    };
    bool more = true;
    while (more) {
      if (addr >= pic_mbs) throw SyntaxError("macroblock address past the end of the picture");
      check_end();
      if (cabac_) {
        bool skip = false;
        if (header_.slice_type != 2) {
          int a = neighbor_mb_at(addr, -1, 0);
          int b = neighbor_mb_at(addr, 0, -1);
          unsigned inc = unsigned(a >= 0 && !mbs_[a].skip) + unsigned(b >= 0 && !mbs_[b].skip);
          element_ = "mb_skip_flag";
          skip = decision((header_.slice_type == 1 ? 24 : 11) + inc) != 0;
        }
        begin_mb(addr);
        if (skip) {
          skip_mb();
          finish(emit, header_.slice_type == 1 ? "B_Skip" : "P_Skip");
        } else {
          macroblock_layer();
          finish(emit, finish_name_);
        }
        outcome.mb_count++;
        addr++;
        element_ = "end_of_slice_flag";
        more = !engine_.terminate();
        if (engine_.overrun()) throw SyntaxError("read past the end of the slice data");
        continue;
      }
      if (header_.slice_type != 2) {
        unsigned run = bits_.ue_max(pic_mbs - addr, "mb_skip_run");
        for (unsigned i = 0; i < run; i++) {
          check_end();
          begin_mb(addr);
          skip_mb();
          finish(emit, header_.slice_type == 1 ? "B_Skip" : "P_Skip");
          outcome.mb_count++;
          addr++;
        }
        if (run > 0) more = bits_.more_rbsp_data();
        if (!more) break;
      }
      if (addr >= pic_mbs) throw SyntaxError("macroblock address past the end of the picture");
      check_end();
      begin_mb(addr);
      macroblock_layer();
      finish(emit, finish_name_);
      outcome.mb_count++;
      addr++;
      more = bits_.more_rbsp_data();
    }
  } catch (const SyntaxError& e) {
    outcome.bad = true;
    outcome.error = e.what();
  }
  outcome.bins = engine_.bins();
  outcome.residual_bins = residual_bins_;
  return outcome;
}

// Slice data of an MBAFF frame, 7.3.4: pairs in raster order, top macroblock first
SliceOutcome MacroblockDecoder::run_mbaff(const std::function<void(const MbRec&, const std::string&)>& emit) {
  SliceOutcome outcome;
  outcome.first_mb = header_.first_mb * 2;
  unsigned pic_mbs = context_.width_mbs * context_.height_mbs;
  unsigned addr = header_.first_mb * 2;
  bool inter_slice = header_.slice_type != 2;
  const char* skip_name = header_.slice_type == 1 ? "B_Skip" : "P_Skip";
  try {
    bool more = true;
    bool bottom_skip_known = false;
    bool bottom_skip = false;
    // A slice that continues past the next slice's first macroblock is bad
    auto check_end = [&]() {
      if (context_.end_mb_valid && addr >= context_.end_mb) throw SyntaxError("slice runs into the next slice");
    };
    while (more) {
      if (addr >= pic_mbs) throw SyntaxError("macroblock address past the end of the picture");
      check_end();
      addr_ = addr;
      bool top = (addr & 1) == 0;
      if (top) set_field(infer_field());

      // CAVLC skip run, which may end inside a pair
      bool skipped_before = false;
      if (!cabac_ && inter_slice) {
        unsigned run = bits_.ue_max(pic_mbs - addr, "mb_skip_run");
        skipped_before = run > 0;
        for (unsigned i = 0; i < run; i++) {
          check_end();
          addr_ = addr;
          if ((addr & 1) == 0) set_field(infer_field());
          begin_mb(addr);
          skip_mb();
          finish(emit, skip_name);
          addr++;
        }
        if (run > 0 && !bits_.more_rbsp_data()) {
          if (holding_top_) throw SyntaxError("slice ends inside a macroblock pair");
          break;
        }
        if (addr >= pic_mbs) throw SyntaxError("macroblock address past the end of the picture");
        check_end();
        addr_ = addr;
        top = (addr & 1) == 0;
        if (top && skipped_before) set_field(infer_field());
      }

      // CABAC skip flags; a skipped top macroblock reads its bottom's flag, and then the field flag
      bool skip = false;
      if (cabac_ && inter_slice) {
        if (!top && bottom_skip_known) {
          skip = bottom_skip;
        } else {
          int a = neighbor_mb(-1, 0);
          int b = neighbor_mb(0, -1);
          unsigned inc = unsigned(a >= 0 && !mbs_[a].skip) + unsigned(b >= 0 && !mbs_[b].skip);
          element_ = "mb_skip_flag";
          skip = decision((header_.slice_type == 1 ? 24 : 11) + inc) != 0;
        }
      }
      bottom_skip_known = false;
      begin_mb(addr);
      if (skip) {
        skip_mb();
        finish(emit, skip_name);
        if (top) {
          addr_ = addr + 1;
          int a = neighbor_mb(-1, 0);
          int b = neighbor_mb(0, -1);
          unsigned inc = unsigned(a >= 0 && !mbs_[a].skip) + unsigned(b >= 0 && !mbs_[b].skip);
          element_ = "mb_skip_flag";
          bottom_skip = decision((header_.slice_type == 1 ? 24 : 11) + inc) != 0;
          bottom_skip_known = true;
          if (!bottom_skip) {
            set_field(read_field_flag());
            mbs_[addr].field = mb_field_;
          }
        }
      } else {
        bool read_flag = top || (!cabac_ && skipped_before);
        if (read_flag) {
          set_field(read_field_flag());
          if (!top) mbs_[addr - 1].field = mb_field_;
          begin_mb(addr);
        }
        macroblock_layer();
        finish(emit, finish_name_);
      }
      addr++;

      // end_of_slice_flag follows the bottom macroblock only
      if (cabac_) {
        if (!top) {
          element_ = "end_of_slice_flag";
          more = !engine_.terminate();
          if (engine_.overrun()) throw SyntaxError("read past the end of the slice data");
        }
      } else {
        more = bits_.more_rbsp_data();
        if (!more && (addr & 1)) throw SyntaxError("slice ends inside a macroblock pair");
      }
    }
  } catch (const SyntaxError& e) {
    outcome.bad = true;
    outcome.error = e.what();
  }

  // A pair that fails in its bottom macroblock loses its held top macroblock as well
  holding_top_ = false;
  outcome.mb_count = emitted_;
  outcome.bins = engine_.bins();
  outcome.residual_bins = residual_bins_;
  return outcome;
}

}  // namespace

SliceOutcome decode_slice_data(const NalUnit& nal, SliceContext& context,
                               const std::function<void(const MbRec&, const std::string&)>& emit) {
  BitReader bits(nal.rbsp.data(), nal.rbsp_bits);
  MacroblockDecoder decoder(bits, context);
  return decoder.run(nal, emit);
}

}  // namespace ntv
