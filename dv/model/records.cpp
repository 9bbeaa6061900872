// Syntax ring records and host ring entries
#include "records.h"

namespace ntv {

SliceRec::SliceRec() {
  for (auto& matrix : scaling4) matrix.fill(16);
  for (auto& matrix : scaling8) matrix.fill(16);
}

unsigned MbRec::words() const {
  unsigned n = 1;
  if (mb_class == MB_INTER) n += MB_MVD_WORDS;
  n += unsigned((coefs.size() + COEF_PAIRS_PER_WORD - 1) / COEF_PAIRS_PER_WORD);
  if (mb_class == MB_IPCM) n += MB_PCM_WORDS;
  return n;
}

Bits<16> pack_ref_entry(const RefEntry& e) {
  Bits<16> bits;
  Packer<16> p(bits);
  p.put(32, uint32_t(e.poc_top));
  p.put(32, uint32_t(e.poc_bottom));
  p.put(16, e.serial);
  p.put(5, e.slot);
  p.put(1, e.valid);
  p.put(2, e.parity);
  p.put(1, e.long_term);
  p.put(1, e.substitute);
  p.put(1, e.errored);
  return bits;
}

RefEntry unpack_ref_entry(const Bits<16>& bits) {
  RefEntry e;
  Unpacker<16> u(bits);
  e.poc_top = int32_t(u.get_signed(32));
  e.poc_bottom = int32_t(u.get_signed(32));
  e.serial = uint16_t(u.get(16));
  e.slot = uint8_t(u.get(5));
  e.valid = u.get(1);
  e.parity = uint8_t(u.get(2));
  e.long_term = u.get(1);
  e.substitute = u.get(1);
  e.errored = u.get(1);
  return e;
}

Bits<8> pack_weight_entry(const WeightEntry& e) {
  Bits<8> bits;
  Packer<8> p(bits);
  p.put(9, uint64_t(int64_t(e.luma_weight)));
  p.put(8, uint64_t(int64_t(e.luma_offset)));
  p.put(9, uint64_t(int64_t(e.cb_weight)));
  p.put(8, uint64_t(int64_t(e.cb_offset)));
  p.put(9, uint64_t(int64_t(e.cr_weight)));
  p.put(8, uint64_t(int64_t(e.cr_offset)));
  p.put(1, e.luma_flag);
  p.put(1, e.chroma_flag);
  return bits;
}

WeightEntry unpack_weight_entry(const Bits<8>& bits) {
  WeightEntry e;
  Unpacker<8> u(bits);
  e.luma_weight = int16_t(u.get_signed(9));
  e.luma_offset = int16_t(u.get_signed(8));
  e.cb_weight = int16_t(u.get_signed(9));
  e.cb_offset = int16_t(u.get_signed(8));
  e.cr_weight = int16_t(u.get_signed(9));
  e.cr_offset = int16_t(u.get_signed(8));
  e.luma_flag = u.get(1);
  e.chroma_flag = u.get(1);
  return e;
}

Record pack_pic(const PicRec& r) {
  Record rec(1);
  Packer<32> p(rec[0]);
  p.put(8, REC_PIC);
  p.put(8, 1);
  p.put(32, r.pic_num);
  p.put(4, 0);
  p.put(4, r.ctx);
  p.put(4, r.job);
  p.put(5, r.slot);
  p.put(9, r.width_mbs);
  p.put(8, r.height_mbs);
  p.put(16, r.serial);
  p.put(32, uint32_t(r.poc_top));
  p.put(32, uint32_t(r.poc_bottom));
  p.put(2, r.structure);
  p.put(2, r.chroma_format);
  p.put(1, r.frame_mbs_only);
  p.put(1, r.mbaff);
  p.put(1, r.second_field);
  p.put(1, r.idr);
  p.put(1, r.nal_ref);
  return rec;
}

bool unpack_pic(const Record& rec, PicRec& r) {
  if (rec.empty() || record_kind(rec[0]) != REC_PIC) return false;
  Unpacker<32> u(rec[0], 16);
  r.pic_num = uint32_t(u.get(32));
  u.get(4);
  r.ctx = uint8_t(u.get(4));
  r.job = uint8_t(u.get(4));
  r.slot = uint8_t(u.get(5));
  r.width_mbs = uint16_t(u.get(9));
  r.height_mbs = uint8_t(u.get(8));
  r.serial = uint16_t(u.get(16));
  r.poc_top = int32_t(u.get_signed(32));
  r.poc_bottom = int32_t(u.get_signed(32));
  r.structure = uint8_t(u.get(2));
  r.chroma_format = uint8_t(u.get(2));
  r.frame_mbs_only = u.get(1);
  r.mbaff = u.get(1);
  r.second_field = u.get(1);
  r.idr = u.get(1);
  r.nal_ref = u.get(1);
  return true;
}

Record pack_slice(const SliceRec& r) {
  Record rec(SLICE_REC_WORDS);

  // Word 0
  Packer<32> p(rec[0]);
  p.put(8, REC_SLICE);
  p.put(8, SLICE_REC_WORDS);
  p.put(32, 0);
  p.put(16, r.slice_num);
  p.put(16, r.first_mb);
  p.put(2, r.slice_type);
  p.put(2, r.structure);
  p.put(1, r.mbaff);
  p.put(1, r.cabac);
  p.put(2, r.cabac_init_idc);
  p.put(6, r.slice_qp);
  p.put(5, uint64_t(int64_t(r.chroma_qp_offset)));
  p.put(5, uint64_t(int64_t(r.second_chroma_qp_offset)));
  p.put(2, r.disable_deblocking);
  p.put(4, uint64_t(int64_t(r.alpha_offset_div2)));
  p.put(4, uint64_t(int64_t(r.beta_offset_div2)));
  p.put(1, r.constrained_intra);
  p.put(1, r.transform_8x8_mode);
  p.put(1, r.direct_8x8_inference);
  p.put(1, r.direct_spatial);
  p.put(1, r.weighted_pred);
  p.put(2, r.weighted_bipred_idc);
  p.put(3, r.luma_log2_denom);
  p.put(3, r.chroma_log2_denom);
  p.put(6, r.num_ref_l0);
  p.put(6, r.num_ref_l1);
  p.put(16, r.end_mb);
  p.put(1, r.end_mb_valid);

  // Scaling words 1 to 7
  for (unsigned list = 0; list < 6; list++)
    for (unsigned i = 0; i < 16; i++)
      rec[SLICE_SCALING_WORD + list / 2].b[(list & 1) * 16 + i] = r.scaling4[list][i];
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 64; i++)
      rec[SLICE_SCALING_WORD + 3 + list * 2 + i / 32].b[i % 32] = r.scaling8[list][i];

  // Reference lists, two entries per word
  for (unsigned list = 0; list < 2; list++) {
    unsigned base = list ? SLICE_LIST1_WORD : SLICE_LIST0_WORD;
    for (unsigned i = 0; i < 32; i++) {
      Bits<16> e = pack_ref_entry(r.list[list][i]);
      for (unsigned k = 0; k < 16; k++) rec[base + i / 2].b[(i & 1) * 16 + k] = e.b[k];
    }
  }

  // Weights, four entries per word
  for (unsigned list = 0; list < 2; list++) {
    unsigned base = list ? SLICE_WEIGHT1_WORD : SLICE_WEIGHT0_WORD;
    for (unsigned i = 0; i < 32; i++) {
      Bits<8> e = pack_weight_entry(r.weight[list][i]);
      for (unsigned k = 0; k < 8; k++) rec[base + i / 4].b[(i & 3) * 8 + k] = e.b[k];
    }
  }
  return rec;
}

bool unpack_slice(const Record& rec, SliceRec& r) {
  if (rec.size() != SLICE_REC_WORDS || record_kind(rec[0]) != REC_SLICE) return false;

  // Word 0
  Unpacker<32> u(rec[0], 48);
  r.slice_num = uint16_t(u.get(16));
  r.first_mb = uint16_t(u.get(16));
  r.slice_type = uint8_t(u.get(2));
  r.structure = uint8_t(u.get(2));
  r.mbaff = u.get(1);
  r.cabac = u.get(1);
  r.cabac_init_idc = uint8_t(u.get(2));
  r.slice_qp = uint8_t(u.get(6));
  r.chroma_qp_offset = int8_t(u.get_signed(5));
  r.second_chroma_qp_offset = int8_t(u.get_signed(5));
  r.disable_deblocking = uint8_t(u.get(2));
  r.alpha_offset_div2 = int8_t(u.get_signed(4));
  r.beta_offset_div2 = int8_t(u.get_signed(4));
  r.constrained_intra = u.get(1);
  r.transform_8x8_mode = u.get(1);
  r.direct_8x8_inference = u.get(1);
  r.direct_spatial = u.get(1);
  r.weighted_pred = u.get(1);
  r.weighted_bipred_idc = uint8_t(u.get(2));
  r.luma_log2_denom = uint8_t(u.get(3));
  r.chroma_log2_denom = uint8_t(u.get(3));
  r.num_ref_l0 = uint8_t(u.get(6));
  r.num_ref_l1 = uint8_t(u.get(6));
  r.end_mb = uint16_t(u.get(16));
  r.end_mb_valid = u.get(1);

  // Scaling words 1 to 7
  for (unsigned list = 0; list < 6; list++)
    for (unsigned i = 0; i < 16; i++)
      r.scaling4[list][i] = rec[SLICE_SCALING_WORD + list / 2].b[(list & 1) * 16 + i];
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 64; i++)
      r.scaling8[list][i] = rec[SLICE_SCALING_WORD + 3 + list * 2 + i / 32].b[i % 32];

  // Reference lists and weights
  for (unsigned list = 0; list < 2; list++) {
    unsigned base = list ? SLICE_LIST1_WORD : SLICE_LIST0_WORD;
    for (unsigned i = 0; i < 32; i++) {
      Bits<16> e;
      for (unsigned k = 0; k < 16; k++) e.b[k] = rec[base + i / 2].b[(i & 1) * 16 + k];
      r.list[list][i] = unpack_ref_entry(e);
    }
    base = list ? SLICE_WEIGHT1_WORD : SLICE_WEIGHT0_WORD;
    for (unsigned i = 0; i < 32; i++) {
      Bits<8> e;
      for (unsigned k = 0; k < 8; k++) e.b[k] = rec[base + i / 4].b[(i & 3) * 8 + k];
      r.weight[list][i] = unpack_weight_entry(e);
    }
  }
  return true;
}

Record pack_mb(const MbRec& r) {
  Record rec(r.words());

  // Word 0
  Packer<32> p(rec[0]);
  p.put(8, REC_MB);
  p.put(8, rec.size());
  p.put(16, r.mb_addr);
  p.put(8, r.mb_x);
  p.put(8, r.mb_y);
  p.put(4, r.mb_class);
  p.put(2, r.part);
  for (unsigned i = 0; i < 2; i++) p.put(2, r.part_pred[i]);
  for (unsigned i = 0; i < 4; i++) p.put(2, r.sub_part[i]);
  for (unsigned i = 0; i < 4; i++) p.put(2, r.sub_pred[i]);
  p.put(2, r.intra16_mode);
  p.put(2, r.intra_chroma_mode);
  for (unsigned i = 0; i < 16; i++) p.put(4, r.intra_modes[i]);
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 4; i++) p.put(5, r.ref_idx[list][i]);
  p.put(6, r.qp);
  p.put(1, r.transform_8x8);
  p.put(1, r.field);
  p.put(6, r.cbp);
  p.put(16, r.nonzero);
  p.put(9, r.coefs.size());
  p.put(8, r.emap);

  // MVD words
  unsigned word = 1;
  if (r.mb_class == MB_INTER) {
    for (unsigned list = 0; list < 2; list++)
      for (unsigned i = 0; i < 16; i++) {
        Word& w = rec[word + list * 2 + i / 8];
        w.set((i % 8) * 32, 16, uint16_t(r.mvd[list][i].x));
        w.set((i % 8) * 32 + 16, 16, uint16_t(r.mvd[list][i].y));
      }
    word += MB_MVD_WORDS;
  }

  // Coefficient pairs
  for (std::size_t i = 0; i < r.coefs.size(); i++) {
    Word& w = rec[word + i / COEF_PAIRS_PER_WORD];
    unsigned lsb = unsigned(i % COEF_PAIRS_PER_WORD) * 32;
    w.set(lsb, 6, r.coefs[i].position);
    w.set(lsb + 8, 6, r.coefs[i].block);
    w.set(lsb + 16, 16, uint16_t(r.coefs[i].level));
  }
  word += unsigned((r.coefs.size() + COEF_PAIRS_PER_WORD - 1) / COEF_PAIRS_PER_WORD);

  // PCM samples
  if (r.mb_class == MB_IPCM)
    for (unsigned i = 0; i < 384; i++) rec[word + i / 32].b[i % 32] = r.pcm[i];
  return rec;
}

bool unpack_mb(const Record& rec, MbRec& r) {
  if (rec.empty() || record_kind(rec[0]) != REC_MB) return false;

  // Word 0
  Unpacker<32> u(rec[0], 16);
  r.mb_addr = uint16_t(u.get(16));
  r.mb_x = uint8_t(u.get(8));
  r.mb_y = uint8_t(u.get(8));
  r.mb_class = uint8_t(u.get(4));
  r.part = uint8_t(u.get(2));
  for (unsigned i = 0; i < 2; i++) r.part_pred[i] = uint8_t(u.get(2));
  for (unsigned i = 0; i < 4; i++) r.sub_part[i] = uint8_t(u.get(2));
  for (unsigned i = 0; i < 4; i++) r.sub_pred[i] = uint8_t(u.get(2));
  r.intra16_mode = uint8_t(u.get(2));
  r.intra_chroma_mode = uint8_t(u.get(2));
  for (unsigned i = 0; i < 16; i++) r.intra_modes[i] = uint8_t(u.get(4));
  for (unsigned list = 0; list < 2; list++)
    for (unsigned i = 0; i < 4; i++) r.ref_idx[list][i] = uint8_t(u.get(5));
  r.qp = uint8_t(u.get(6));
  r.transform_8x8 = u.get(1);
  r.field = u.get(1);
  r.cbp = uint8_t(u.get(6));
  r.nonzero = uint16_t(u.get(16));
  unsigned count = unsigned(u.get(9));
  r.emap = uint8_t(u.get(8));
  r.coefs.assign(count, CoefPair{});
  if (rec.size() != r.words() || record_words(rec[0]) != rec.size()) return false;

  // MVD words
  unsigned word = 1;
  if (r.mb_class == MB_INTER) {
    for (unsigned list = 0; list < 2; list++)
      for (unsigned i = 0; i < 16; i++) {
        const Word& w = rec[word + list * 2 + i / 8];
        r.mvd[list][i].x = int16_t(w.get((i % 8) * 32, 16));
        r.mvd[list][i].y = int16_t(w.get((i % 8) * 32 + 16, 16));
      }
    word += MB_MVD_WORDS;
  }

  // Coefficient pairs
  for (unsigned i = 0; i < count; i++) {
    const Word& w = rec[word + i / COEF_PAIRS_PER_WORD];
    unsigned lsb = (i % COEF_PAIRS_PER_WORD) * 32;
    r.coefs[i].position = uint8_t(w.get(lsb, 6));
    r.coefs[i].block = uint8_t(w.get(lsb + 8, 6));
    r.coefs[i].level = int16_t(w.get(lsb + 16, 16));
  }
  word += (count + COEF_PAIRS_PER_WORD - 1) / COEF_PAIRS_PER_WORD;

  // PCM samples
  if (r.mb_class == MB_IPCM)
    for (unsigned i = 0; i < 384; i++) r.pcm[i] = rec[word + i / 32].b[i % 32];
  return true;
}

Record pack_conceal(const ConcealRec& r) {
  Record rec(1);
  Packer<32> p(rec[0]);
  p.put(8, REC_CONCEAL);
  p.put(8, 1);
  p.put(32, 0);
  p.put(16, r.first_mb);
  p.put(16, r.count);
  p.put(2, r.mode);
  Bits<16> e = pack_ref_entry(r.ref_pic);
  for (unsigned i = 0; i < 128; i++) p.put(1, e.get(i, 1));
  return rec;
}

bool unpack_conceal(const Record& rec, ConcealRec& r) {
  if (rec.size() != 1 || record_kind(rec[0]) != REC_CONCEAL) return false;
  Unpacker<32> u(rec[0], 48);
  r.first_mb = uint16_t(u.get(16));
  r.count = uint16_t(u.get(16));
  r.mode = uint8_t(u.get(2));
  Bits<16> e;
  for (unsigned i = 0; i < 128; i++) e.set(i, 1, u.get(1));
  r.ref_pic = unpack_ref_entry(e);
  return true;
}

Record pack_end(const EndRec& r) {
  Record rec(1);
  Packer<32> p(rec[0]);
  p.put(8, r.abort ? REC_ABORT : REC_END);
  p.put(8, 1);
  p.put(32, r.errmb);
  p.put(16, r.slices);
  p.put(16, r.bad_slices);
  return rec;
}

bool unpack_end(const Record& rec, EndRec& r) {
  if (rec.size() != 1) return false;
  uint8_t kind = record_kind(rec[0]);
  if (kind != REC_END && kind != REC_ABORT) return false;
  Unpacker<32> u(rec[0], 16);
  r.abort = kind == REC_ABORT;
  r.errmb = uint32_t(u.get(32));
  r.slices = uint16_t(u.get(16));
  r.bad_slices = uint16_t(u.get(16));
  return true;
}

Bits<64> pack_cmd(const CmdEntry& e) {
  Bits<64> bits;
  Packer<64> p(bits);
  p.put(8, e.opcode);
  p.put(8, e.ctx);
  p.put(16, 0);
  p.put(32, e.tag);
  p.put(64, e.addr0);
  p.put(64, e.addr1);
  p.put(32, e.len0);
  p.put(32, e.len1);
  p.put(32, e.len2);
  return bits;
}

CmdEntry unpack_cmd(const Bits<64>& bits) {
  CmdEntry e;
  Unpacker<64> u(bits);
  e.opcode = uint8_t(u.get(8));
  e.ctx = uint8_t(u.get(8));
  u.get(16);
  e.tag = uint32_t(u.get(32));
  e.addr0 = u.get(64);
  e.addr1 = u.get(64);
  e.len0 = uint32_t(u.get(32));
  e.len1 = uint32_t(u.get(32));
  e.len2 = uint32_t(u.get(32));
  return e;
}

Bits<32> pack_cpl(const CplEntry& e) {
  Bits<32> bits;
  Packer<32> p(bits);
  p.put(8, e.kind);
  p.put(8, e.ctx);
  p.put(8, e.code);
  p.put(8, e.slot);
  p.put(32, e.tag);
  p.put(32, e.word2);
  p.put(32, e.word3);
  return bits;
}

CplEntry unpack_cpl(const Bits<32>& bits) {
  CplEntry e;
  Unpacker<32> u(bits);
  e.kind = uint8_t(u.get(8));
  e.ctx = uint8_t(u.get(8));
  e.code = uint8_t(u.get(8));
  e.slot = uint8_t(u.get(8));
  e.tag = uint32_t(u.get(32));
  e.word2 = uint32_t(u.get(32));
  e.word3 = uint32_t(u.get(32));
  return e;
}

std::vector<Record> split_records(const std::vector<uint8_t>& bytes) {
  std::vector<Record> out;
  std::size_t words = bytes.size() / WORD_BYTES;
  std::size_t i = 0;
  while (i < words) {
    unsigned length = bytes[i * WORD_BYTES + 1];
    if (length == 0 || i + length > words) break;
    Record rec(length);
    for (unsigned w = 0; w < length; w++)
      for (unsigned k = 0; k < WORD_BYTES; k++) rec[w].b[k] = bytes[(i + w) * WORD_BYTES + k];
    out.push_back(rec);
    i += length;
  }
  return out;
}

void append_record(std::vector<uint8_t>& bytes, const Record& rec) {
  for (const Word& w : rec) bytes.insert(bytes.end(), w.b.begin(), w.b.end());
}

}  // namespace ntv
