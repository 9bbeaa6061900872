// Syntax ring records and host ring entries
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace ntv {

// Record kinds
enum RecKind : uint8_t {
  REC_PIC = 1,
  REC_SLICE = 2,
  REC_MB = 3,
  REC_CONCEAL = 4,
  REC_END = 5,
  REC_ABORT = 6
};

enum SliceType : uint8_t { SLICE_P = 0, SLICE_B = 1, SLICE_I = 2 };
enum Parity : uint8_t { FIELD_FRAME = 0, FIELD_TOP = 1, FIELD_BOTTOM = 2 };

enum MbClass : uint8_t {
  MB_I4X4 = 0,
  MB_I8X8 = 1,
  MB_I16X16 = 2,
  MB_IPCM = 3,
  MB_INTER = 4,
  MB_P_SKIP = 5,
  MB_B_SKIP = 6,
  MB_B_DIRECT = 7
};

enum Part : uint8_t { PART_16X16 = 0, PART_16X8 = 1, PART_8X16 = 2, PART_8X8 = 3 };
enum SubPart : uint8_t { SUB_8X8 = 0, SUB_8X4 = 1, SUB_4X8 = 2, SUB_4X4 = 3 };
enum Pred : uint8_t { PRED_DIRECT = 0, PRED_L0 = 1, PRED_L1 = 2, PRED_BI = 3 };
enum Conceal : uint8_t { CONCEAL_NONE = 0, CONCEAL_TEMPORAL = 1, CONCEAL_SPATIAL = 2 };
enum Emap : uint8_t {
  EMAP_DECODED = 0,
  EMAP_CONCEALED = 1,
  EMAP_SUBSTITUTED = 2,
  EMAP_ERROR_REF = 3
};

enum Opcode : uint8_t { OP_OPEN = 1, OP_DECODE = 2, OP_FLUSH = 3, OP_CLOSE = 4 };
enum CplKind : uint8_t { CPL_PIC = 1, CPL_DONE = 2 };
enum Status : uint8_t {
  ST_OK = 0,
  ST_CONCEALED = 1,
  ST_BUS_ERROR = 2,
  ST_TIMEOUT = 3,
  ST_ABORTED = 4,
  ST_UNSUPPORTED = 5,
  ST_BAD_COMMAND = 6
};
enum PicStruct : uint8_t { PS_FRAME = 0, PS_TOP = 1, PS_BOTTOM = 2, PS_PAIR = 3, PS_MBAFF = 4 };

// Coefficient block ids
constexpr unsigned BLK_LUMA_DC = 16;
constexpr unsigned BLK_CB_DC = 17;
constexpr unsigned BLK_CR_DC = 18;
constexpr unsigned BLK_CB_AC = 20;
constexpr unsigned BLK_CR_AC = 24;

constexpr unsigned WORD_BYTES = 32;
constexpr unsigned SLICE_REC_WORDS = 56;
constexpr unsigned SLICE_SCALING_WORD = 1;
constexpr unsigned SLICE_LIST0_WORD = 8;
constexpr unsigned SLICE_LIST1_WORD = 24;
constexpr unsigned SLICE_WEIGHT0_WORD = 40;
constexpr unsigned SLICE_WEIGHT1_WORD = 48;
constexpr unsigned MB_MVD_WORDS = 4;
constexpr unsigned MB_PCM_WORDS = 12;
constexpr unsigned MB_MAX_COEFS = 408;
constexpr unsigned COEF_PAIRS_PER_WORD = 8;

// Little-endian bit field of a fixed byte size; bit 0 is bit 0 of byte 0
template <unsigned Bytes>
struct Bits {
  std::array<uint8_t, Bytes> b{};

  uint64_t get(unsigned lsb, unsigned width) const {
    uint64_t v = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      v |= uint64_t((b[bit >> 3] >> (bit & 7)) & 1) << i;
    }
    return v;
  }

  int64_t get_signed(unsigned lsb, unsigned width) const {
    uint64_t v = get(lsb, width);
    if (width < 64 && (v >> (width - 1)) & 1) v |= ~uint64_t(0) << width;
    return int64_t(v);
  }

  void set(unsigned lsb, unsigned width, uint64_t v) {
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      uint8_t mask = uint8_t(1u << (bit & 7));
      if ((v >> i) & 1)
        b[bit >> 3] |= mask;
      else
        b[bit >> 3] &= uint8_t(~mask);
    }
  }
};

using Word = Bits<32>;

// Packs fields from the least significant end, that is in reverse declaration order
template <unsigned Bytes>
struct Packer {
  Bits<Bytes>& bits;
  unsigned pos = 0;
  explicit Packer(Bits<Bytes>& target, unsigned start = 0) : bits(target), pos(start) {}
  void put(unsigned width, uint64_t v) {
    bits.set(pos, width, v);
    pos += width;
  }
};

template <unsigned Bytes>
struct Unpacker {
  const Bits<Bytes>& bits;
  unsigned pos = 0;
  explicit Unpacker(const Bits<Bytes>& source, unsigned start = 0) : bits(source), pos(start) {}
  uint64_t get(unsigned width) {
    uint64_t v = bits.get(pos, width);
    pos += width;
    return v;
  }
  int64_t get_signed(unsigned width) {
    int64_t v = bits.get_signed(pos, width);
    pos += width;
    return v;
  }
};

struct Mv {
  int16_t x = 0;
  int16_t y = 0;
};

struct PicRec {
  uint32_t pic_num = 0;
  uint8_t ctx = 0;
  uint8_t job = 0;
  uint8_t slot = 0;
  uint16_t width_mbs = 0;
  uint8_t height_mbs = 0;
  uint16_t serial = 0;
  int32_t poc_top = 0;
  int32_t poc_bottom = 0;
  uint8_t structure = FIELD_FRAME;
  uint8_t chroma_format = 1;
  bool frame_mbs_only = true;
  bool mbaff = false;
  bool second_field = false;
  bool idr = false;
  bool nal_ref = false;
};

struct RefEntry {
  int32_t poc_top = 0;
  int32_t poc_bottom = 0;
  uint16_t serial = 0;
  uint8_t slot = 0;
  bool valid = false;
  uint8_t parity = FIELD_FRAME;
  bool long_term = false;
  bool substitute = false;
  bool errored = false;
};

struct WeightEntry {
  int16_t luma_weight = 0;
  int16_t luma_offset = 0;
  int16_t cb_weight = 0;
  int16_t cb_offset = 0;
  int16_t cr_weight = 0;
  int16_t cr_offset = 0;
  bool luma_flag = false;
  bool chroma_flag = false;
};

struct SliceRec {
  uint16_t slice_num = 0;
  uint16_t first_mb = 0;
  uint8_t slice_type = SLICE_I;
  uint8_t structure = FIELD_FRAME;
  bool mbaff = false;
  bool cabac = false;
  uint8_t cabac_init_idc = 0;
  uint8_t slice_qp = 0;
  int8_t chroma_qp_offset = 0;
  int8_t second_chroma_qp_offset = 0;
  uint8_t disable_deblocking = 0;
  int8_t alpha_offset_div2 = 0;
  int8_t beta_offset_div2 = 0;
  bool constrained_intra = false;
  bool transform_8x8_mode = false;
  bool direct_8x8_inference = false;
  bool direct_spatial = false;
  bool weighted_pred = false;
  uint8_t weighted_bipred_idc = 0;
  uint8_t luma_log2_denom = 0;
  uint8_t chroma_log2_denom = 0;
  uint8_t num_ref_l0 = 0;
  uint8_t num_ref_l1 = 0;
  uint16_t end_mb = 0;
  bool end_mb_valid = false;

  // Lists 0-5 are 4x4 (Intra Y, Cb, Cr, Inter Y, Cb, Cr), raster order
  std::array<std::array<uint8_t, 16>, 6> scaling4{};
  // Intra Y and Inter Y 8x8, raster order
  std::array<std::array<uint8_t, 64>, 2> scaling8{};
  std::array<std::array<RefEntry, 32>, 2> list{};
  std::array<std::array<WeightEntry, 32>, 2> weight{};

  SliceRec();
};

struct CoefPair {
  uint8_t position = 0;
  uint8_t block = 0;
  int16_t level = 0;
};

struct MbRec {
  uint16_t mb_addr = 0;
  uint8_t mb_x = 0;
  uint8_t mb_y = 0;
  uint8_t mb_class = MB_I4X4;
  uint8_t part = PART_16X16;
  std::array<uint8_t, 2> part_pred{};
  std::array<uint8_t, 4> sub_part{};
  std::array<uint8_t, 4> sub_pred{};
  uint8_t intra16_mode = 0;
  uint8_t intra_chroma_mode = 0;
  std::array<uint8_t, 16> intra_modes{};
  std::array<std::array<uint8_t, 4>, 2> ref_idx{};
  uint8_t qp = 0;
  bool transform_8x8 = false;
  bool field = false;
  uint8_t cbp = 0;
  uint16_t nonzero = 0;
  uint8_t emap = EMAP_DECODED;

  // MVD per luma4x4BlkIdx, [list][block]
  std::array<std::array<Mv, 16>, 2> mvd{};
  std::vector<CoefPair> coefs;
  // 256 luma, 64 Cb, 64 Cr samples
  std::array<uint8_t, 384> pcm{};

  unsigned words() const;
};

struct ConcealRec {
  uint16_t first_mb = 0;
  uint16_t count = 0;
  uint8_t mode = CONCEAL_NONE;
  RefEntry ref_pic;
};

// End-of-picture and abort records share one layout
struct EndRec {
  bool abort = false;
  uint32_t errmb = 0;
  uint16_t slices = 0;
  uint16_t bad_slices = 0;
};

struct CmdEntry {
  uint8_t opcode = 0;
  uint8_t ctx = 0;
  uint32_t tag = 0;
  uint64_t addr0 = 0;
  uint64_t addr1 = 0;
  uint32_t len0 = 0;
  uint32_t len1 = 0;
  uint32_t len2 = 0;
};

struct CplEntry {
  uint8_t kind = 0;
  uint8_t ctx = 0;
  uint8_t code = 0;
  uint8_t slot = 0;
  uint32_t tag = 0;
  uint32_t word2 = 0;
  uint32_t word3 = 0;
};

using Record = std::vector<Word>;

// Ref entry and weight entry as 128- and 64-bit values
Bits<16> pack_ref_entry(const RefEntry& e);
RefEntry unpack_ref_entry(const Bits<16>& bits);
Bits<8> pack_weight_entry(const WeightEntry& e);
WeightEntry unpack_weight_entry(const Bits<8>& bits);

Record pack_pic(const PicRec& r);
bool unpack_pic(const Record& rec, PicRec& r);
Record pack_slice(const SliceRec& r);
bool unpack_slice(const Record& rec, SliceRec& r);
Record pack_mb(const MbRec& r);
bool unpack_mb(const Record& rec, MbRec& r);
Record pack_conceal(const ConcealRec& r);
bool unpack_conceal(const Record& rec, ConcealRec& r);
Record pack_end(const EndRec& r);
bool unpack_end(const Record& rec, EndRec& r);

Bits<64> pack_cmd(const CmdEntry& e);
CmdEntry unpack_cmd(const Bits<64>& bits);
Bits<32> pack_cpl(const CplEntry& e);
CplEntry unpack_cpl(const Bits<32>& bits);

// Record kind and length from word 0
inline uint8_t record_kind(const Word& w) { return w.b[0]; }
inline uint8_t record_words(const Word& w) { return w.b[1]; }

// Split a byte stream of ring words into records
std::vector<Record> split_records(const std::vector<uint8_t>& bytes);
void append_record(std::vector<uint8_t>& bytes, const Record& rec);

}  // namespace ntv
