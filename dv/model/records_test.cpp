// Record layout self-test
#include <cstdio>
#include <cstring>

#include "records.h"
#include "svdpi.h"

using namespace ntv;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const char* name) {
  std::printf("records: %-28s %s\n", name, ok ? "pass" : "FAIL");
  if (ok)
    passed++;
  else
    failed++;
}

// Compare a packed value from the simulator with a model-packed byte array
template <unsigned Bytes>
bool same(const svBitVecVal* sv, const Bits<Bytes>& model, const char* name) {
  bool ok = true;
  for (unsigned i = 0; i < Bytes; i++) {
    uint8_t b = uint8_t(sv[i / 4] >> ((i % 4) * 8));
    if (b != model.b[i]) {
      if (ok) std::printf("records: %s differs at byte %u: pkg %02x model %02x\n", name, i, b, model.b[i]);
      ok = false;
    }
  }
  return ok;
}

RefEntry sample_ref() {
  RefEntry e;
  e.poc_top = 0x76543210;
  e.poc_bottom = -1000;
  e.serial = 0xA5C3;
  e.slot = 29;
  e.valid = true;
  e.parity = FIELD_TOP;
  e.long_term = false;
  e.substitute = true;
  e.errored = true;
  return e;
}

WeightEntry sample_weight() {
  WeightEntry e;
  e.luma_weight = -128;
  e.luma_offset = 127;
  e.cb_weight = 255;
  e.cb_offset = -1;
  e.cr_weight = 3;
  e.cr_offset = -128;
  e.luma_flag = true;
  e.chroma_flag = false;
  return e;
}

MbRec sample_mb() {
  MbRec r;
  r.mb_addr = 0x2468;
  r.mb_x = 201;
  r.mb_y = 77;
  r.mb_class = MB_INTER;
  r.part = PART_8X16;
  r.part_pred = {3, 1};
  for (unsigned i = 0; i < 4; i++) {
    r.sub_part[i] = uint8_t(i);
    r.sub_pred[i] = uint8_t(3 - i);
  }
  r.intra16_mode = 3;
  r.intra_chroma_mode = 1;
  for (unsigned i = 0; i < 16; i++) r.intra_modes[i] = uint8_t((i * 7 + 3) % 16);
  for (unsigned l = 0; l < 2; l++)
    for (unsigned i = 0; i < 4; i++) r.ref_idx[l][i] = uint8_t(l * 13 + i * 5 + 1);
  r.qp = 51;
  r.transform_8x8 = true;
  r.field = false;
  r.cbp = 0x2D;
  r.nonzero = 0xC35A;
  r.emap = EMAP_SUBSTITUTED;
  return r;
}

bool round_trip_mb(const MbRec& r) {
  Record rec = pack_mb(r);
  MbRec back;
  if (!unpack_mb(rec, back)) return false;
  if (pack_mb(back).size() != rec.size()) return false;
  Record again = pack_mb(back);
  for (std::size_t w = 0; w < rec.size(); w++)
    if (std::memcmp(rec[w].b.data(), again[w].b.data(), WORD_BYTES) != 0) return false;
  return true;
}

}  // namespace

extern "C" int records_check_word(int id, const svBitVecVal* bits) {
  switch (id) {
    case 0: {
      PicRec r;
      r.pic_num = 0x89ABCDEF;
      r.ctx = 5;
      r.job = 10;
      r.slot = 0x13;
      r.width_mbs = 0x15A;
      r.height_mbs = 0xC3;
      r.serial = 0x7E81;
      r.poc_top = -5;
      r.poc_bottom = 0x12345678;
      r.structure = FIELD_BOTTOM;
      r.chroma_format = 1;
      r.frame_mbs_only = true;
      r.mbaff = false;
      r.second_field = true;
      r.idr = false;
      r.nal_ref = true;
      check(same(bits, pack_pic(r)[0], "pic_rec_t"), "pic_rec_t");
      break;
    }
    case 1: {
      SliceRec r;
      r.slice_num = 0xBEEF;
      r.first_mb = 0x1357;
      r.slice_type = SLICE_B;
      r.structure = FIELD_TOP;
      r.mbaff = true;
      r.cabac = false;
      r.cabac_init_idc = 2;
      r.slice_qp = 37;
      r.chroma_qp_offset = -7;
      r.second_chroma_qp_offset = 11;
      r.disable_deblocking = 2;
      r.alpha_offset_div2 = -3;
      r.beta_offset_div2 = 5;
      r.constrained_intra = true;
      r.transform_8x8_mode = false;
      r.direct_8x8_inference = true;
      r.direct_spatial = false;
      r.weighted_pred = true;
      r.weighted_bipred_idc = 2;
      r.luma_log2_denom = 5;
      r.chroma_log2_denom = 3;
      r.num_ref_l0 = 32;
      r.num_ref_l1 = 17;
      check(same(bits, pack_slice(r)[0], "slice_rec_t"), "slice_rec_t word 0");
      break;
    }
    case 2:
      check(same(bits, pack_ref_entry(sample_ref()), "ref_entry_t"), "ref_entry_t");
      break;
    case 3:
      check(same(bits, pack_weight_entry(sample_weight()), "weight_entry_t"), "weight_entry_t");
      break;
    case 4: {
      MbRec r = sample_mb();
      r.coefs.resize(300);
      check(same(bits, pack_mb(r)[0], "mb_rec_t"), "mb_rec_t word 0");
      break;
    }
    case 5: {
      MbRec r = sample_mb();
      r.mvd[0][0].x = -2049;
      r.mvd[0][0].y = 511;
      Bits<4> v;
      for (unsigned k = 0; k < 4; k++) v.b[k] = pack_mb(r)[1].b[k];
      check(same(bits, v, "mv_t"), "mv_t");
      break;
    }
    case 6: {
      MbRec r = sample_mb();
      r.mb_class = MB_I4X4;
      r.coefs.push_back(CoefPair{63, 27, -2063});
      Bits<4> v;
      for (unsigned k = 0; k < 4; k++) v.b[k] = pack_mb(r)[1].b[k];
      check(same(bits, v, "coef_pair_t"), "coef_pair_t");
      break;
    }
    case 7: {
      ConcealRec r;
      r.first_mb = 0x0F0F;
      r.count = 0x8001;
      r.mode = CONCEAL_SPATIAL;
      r.ref_pic = sample_ref();
      check(same(bits, pack_conceal(r)[0], "conceal_rec_t"), "conceal_rec_t");
      break;
    }
    case 8: {
      EndRec r;
      r.errmb = 0xDEADBEEF;
      r.slices = 300;
      r.bad_slices = 7;
      check(same(bits, pack_end(r)[0], "end_rec_t"), "end_rec_t");
      break;
    }
    case 9: {
      CplEntry e;
      e.kind = CPL_PIC;
      e.ctx = 2;
      e.code = PS_MBAFF;
      e.slot = 5;
      e.tag = 77;
      e.word2 = 34;
      e.word3 = 3;
      check(same(bits, pack_cpl(e), "cpl_entry_t"), "cpl_entry_t");
      break;
    }
    default:
      check(false, "unknown check id");
  }
  return 0;
}

extern "C" int records_check_cmd(const svBitVecVal* bits) {
  CmdEntry e;
  e.opcode = OP_OPEN;
  e.ctx = 9;
  e.tag = 0xCAFEF00D;
  e.addr0 = 0x0000008000000000ull;
  e.addr1 = 0x0000001290000000ull;
  e.len0 = 18;
  e.len1 = 0x00300000;
  e.len2 = 0x03000000;
  check(same(bits, pack_cmd(e), "cmd_entry_t"), "cmd_entry_t");
  return 0;
}

// Round trips and word placement that the pkg does not describe
extern "C" int records_report() {
  // Inter record with MVDs and coefficients
  MbRec r = sample_mb();
  for (unsigned l = 0; l < 2; l++)
    for (unsigned i = 0; i < 16; i++) r.mvd[l][i] = Mv{int16_t(i * 3 - 20 + l), int16_t(-int(i) * 5 + l)};
  for (unsigned i = 0; i < 19; i++) r.coefs.push_back(CoefPair{uint8_t(i), uint8_t(i % 28), int16_t(i * 100 - 900)});
  Record rec = pack_mb(r);
  check(rec.size() == 1 + 4 + 3 && record_words(rec[0]) == 8, "inter record length");
  check(rec[3].get(0, 16) == uint16_t(r.mvd[1][0].x) && rec[2].get(7 * 32 + 16, 16) == uint16_t(r.mvd[0][15].y),
        "mvd word placement");
  check(rec[5].get(16, 16) == uint16_t(r.coefs[0].level) && rec[7].get(2 * 32 + 8, 6) == r.coefs[18].block,
        "coefficient word placement");
  check(round_trip_mb(r), "inter record round trip");

  // I_PCM record
  MbRec pcm = sample_mb();
  pcm.mb_class = MB_IPCM;
  for (unsigned i = 0; i < 384; i++) pcm.pcm[i] = uint8_t(i * 7);
  Record pcm_rec = pack_mb(pcm);
  check(pcm_rec.size() == 13 && pcm_rec[1].b[0] == 0 && pcm_rec[12].b[31] == uint8_t(383 * 7), "pcm word placement");
  check(round_trip_mb(pcm), "pcm record round trip");

  // Slice record lists, weights and scaling
  SliceRec s;
  s.list[0][0] = sample_ref();
  s.list[1][31] = sample_ref();
  s.weight[0][1] = sample_weight();
  s.weight[1][31] = sample_weight();
  s.scaling4[3][5] = 99;
  s.scaling8[1][63] = 200;
  Record slice_rec = pack_slice(s);
  check(slice_rec[8].get(0, 32) == 0x76543210u && slice_rec[39].get(128, 32) == 0x76543210u,
        "list word placement");
  check(slice_rec[40].get(64, 9) == uint16_t(-128 & 0x1FF) && slice_rec[55].get(192 + 17, 9) == 255,
        "weight word placement");
  check(slice_rec[2].b[16 + 5] == 99 && slice_rec[7].b[31] == 200 && slice_rec[4].b[0] == 16,
        "scaling word placement");
  SliceRec back;
  bool ok = unpack_slice(slice_rec, back);
  Record again = pack_slice(back);
  for (std::size_t w = 0; ok && w < again.size(); w++)
    ok = std::memcmp(again[w].b.data(), slice_rec[w].b.data(), WORD_BYTES) == 0;
  check(ok, "slice record round trip");

  // Ring split
  std::vector<uint8_t> ring;
  append_record(ring, pack_pic(PicRec{}));
  append_record(ring, slice_rec);
  append_record(ring, rec);
  append_record(ring, pack_end(EndRec{}));
  std::vector<Record> split = split_records(ring);
  check(split.size() == 4 && split[1].size() == 56 && split[2].size() == 8, "ring split");

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed;
}
