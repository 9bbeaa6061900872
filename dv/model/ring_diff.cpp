// Ring comparison by record field
#include <cstdio>
#include <fstream>
#include <iterator>
#include <string>
#include <utility>
#include <vector>

#include "records.h"

using namespace ntv;

namespace {

using Fields = std::vector<std::pair<std::string, std::string>>;

void add(Fields& f, const std::string& name, long long value) { f.emplace_back(name, std::to_string(value)); }

void add_ref(Fields& f, const std::string& name, const RefEntry& e) {
  add(f, name + ".valid", e.valid);
  add(f, name + ".poc_top", e.poc_top);
  add(f, name + ".poc_bottom", e.poc_bottom);
  add(f, name + ".serial", e.serial);
  add(f, name + ".slot", e.slot);
  add(f, name + ".parity", e.parity);
  add(f, name + ".long_term", e.long_term);
  add(f, name + ".substitute", e.substitute);
  add(f, name + ".errored", e.errored);
}

// Every field of a record by name
Fields fields(const Record& rec) {
  Fields f;
  add(f, "kind", record_kind(rec[0]));
  add(f, "words", record_words(rec[0]));
  switch (record_kind(rec[0])) {
    case REC_PIC: {
      PicRec r;
      if (!unpack_pic(rec, r)) break;
      add(f, "pic_num", r.pic_num);
      add(f, "ctx", r.ctx);
      add(f, "job", r.job);
      add(f, "slot", r.slot);
      add(f, "width_mbs", r.width_mbs);
      add(f, "height_mbs", r.height_mbs);
      add(f, "serial", r.serial);
      add(f, "poc_top", r.poc_top);
      add(f, "poc_bottom", r.poc_bottom);
      add(f, "structure", r.structure);
      add(f, "chroma_format", r.chroma_format);
      add(f, "frame_mbs_only", r.frame_mbs_only);
      add(f, "mbaff", r.mbaff);
      add(f, "second_field", r.second_field);
      add(f, "idr", r.idr);
      add(f, "nal_ref", r.nal_ref);
      break;
    }
    case REC_SLICE: {
      SliceRec r;
      if (!unpack_slice(rec, r)) break;
      add(f, "slice_num", r.slice_num);
      add(f, "first_mb", r.first_mb);
      add(f, "slice_type", r.slice_type);
      add(f, "structure", r.structure);
      add(f, "mbaff", r.mbaff);
      add(f, "cabac", r.cabac);
      add(f, "cabac_init_idc", r.cabac_init_idc);
      add(f, "slice_qp", r.slice_qp);
      add(f, "chroma_qp_offset", r.chroma_qp_offset);
      add(f, "second_chroma_qp_offset", r.second_chroma_qp_offset);
      add(f, "disable_deblocking", r.disable_deblocking);
      add(f, "alpha_offset_div2", r.alpha_offset_div2);
      add(f, "beta_offset_div2", r.beta_offset_div2);
      add(f, "constrained_intra", r.constrained_intra);
      add(f, "transform_8x8_mode", r.transform_8x8_mode);
      add(f, "direct_8x8_inference", r.direct_8x8_inference);
      add(f, "direct_spatial", r.direct_spatial);
      add(f, "weighted_pred", r.weighted_pred);
      add(f, "weighted_bipred_idc", r.weighted_bipred_idc);
      add(f, "luma_log2_denom", r.luma_log2_denom);
      add(f, "chroma_log2_denom", r.chroma_log2_denom);
      add(f, "num_ref_l0", r.num_ref_l0);
      add(f, "num_ref_l1", r.num_ref_l1);
      add(f, "end_mb", r.end_mb);
      add(f, "end_mb_valid", r.end_mb_valid);
      for (unsigned l = 0; l < 6; l++)
        for (unsigned i = 0; i < 16; i++) add(f, "scaling4[" + std::to_string(l) + "][" + std::to_string(i) + "]", r.scaling4[l][i]);
      for (unsigned l = 0; l < 2; l++)
        for (unsigned i = 0; i < 64; i++) add(f, "scaling8[" + std::to_string(l) + "][" + std::to_string(i) + "]", r.scaling8[l][i]);
      for (unsigned l = 0; l < 2; l++)
        for (unsigned i = 0; i < 32; i++) {
          std::string name = "list" + std::to_string(l) + "[" + std::to_string(i) + "]";
          add_ref(f, name, r.list[l][i]);
          const WeightEntry& w = r.weight[l][i];
          std::string weight = "weight" + std::to_string(l) + "[" + std::to_string(i) + "]";
          add(f, weight + ".luma", w.luma_weight);
          add(f, weight + ".luma_offset", w.luma_offset);
          add(f, weight + ".cb", w.cb_weight);
          add(f, weight + ".cb_offset", w.cb_offset);
          add(f, weight + ".cr", w.cr_weight);
          add(f, weight + ".cr_offset", w.cr_offset);
          add(f, weight + ".luma_flag", w.luma_flag);
          add(f, weight + ".chroma_flag", w.chroma_flag);
        }
      break;
    }
    case REC_MB: {
      MbRec r;
      if (!unpack_mb(rec, r)) break;
      add(f, "mb_addr", r.mb_addr);
      add(f, "mb_x", r.mb_x);
      add(f, "mb_y", r.mb_y);
      add(f, "mb_class", r.mb_class);
      add(f, "part", r.part);
      for (unsigned i = 0; i < 2; i++) add(f, "part_pred[" + std::to_string(i) + "]", r.part_pred[i]);
      for (unsigned i = 0; i < 4; i++) add(f, "sub_part[" + std::to_string(i) + "]", r.sub_part[i]);
      for (unsigned i = 0; i < 4; i++) add(f, "sub_pred[" + std::to_string(i) + "]", r.sub_pred[i]);
      add(f, "intra16_mode", r.intra16_mode);
      add(f, "intra_chroma_mode", r.intra_chroma_mode);
      for (unsigned i = 0; i < 16; i++) add(f, "intra_modes[" + std::to_string(i) + "]", r.intra_modes[i]);
      for (unsigned l = 0; l < 2; l++)
        for (unsigned i = 0; i < 4; i++)
          add(f, "ref_idx[" + std::to_string(l) + "][" + std::to_string(i) + "]", r.ref_idx[l][i]);
      add(f, "qp", r.qp);
      add(f, "transform_8x8", r.transform_8x8);
      add(f, "field", r.field);
      add(f, "cbp", r.cbp);
      add(f, "nonzero", r.nonzero);
      add(f, "coef_count", long(r.coefs.size()));
      add(f, "emap", r.emap);
      for (unsigned l = 0; l < 2; l++)
        for (unsigned i = 0; i < 16; i++) {
          std::string name = "mvd" + std::to_string(l) + "[" + std::to_string(i) + "]";
          add(f, name + ".x", r.mvd[l][i].x);
          add(f, name + ".y", r.mvd[l][i].y);
        }
      for (std::size_t i = 0; i < r.coefs.size(); i++)
        f.emplace_back("coef[" + std::to_string(i) + "]", std::to_string(r.coefs[i].block) + ":" +
                                                               std::to_string(r.coefs[i].position) + "=" +
                                                               std::to_string(r.coefs[i].level));
      if (r.mb_class == MB_IPCM)
        for (unsigned i = 0; i < 384; i++) add(f, "pcm[" + std::to_string(i) + "]", r.pcm[i]);
      break;
    }
    case REC_CONCEAL: {
      ConcealRec r;
      if (!unpack_conceal(rec, r)) break;
      add(f, "first_mb", r.first_mb);
      add(f, "count", r.count);
      add(f, "mode", r.mode);
      add_ref(f, "ref_pic", r.ref_pic);
      break;
    }
    case REC_END:
    case REC_ABORT: {
      EndRec r;
      if (!unpack_end(rec, r)) break;
      add(f, "errmb", r.errmb);
      add(f, "slices", r.slices);
      add(f, "bad_slices", r.bad_slices);
      break;
    }
    default:
      break;
  }
  return f;
}

bool read_file(const char* path, std::vector<uint8_t>& bytes) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  bytes.assign(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: ntv_ring_diff <expected.bin> <actual.bin>\n");
    return 2;
  }
  std::vector<uint8_t> expected_bytes;
  std::vector<uint8_t> actual_bytes;
  if (!read_file(argv[1], expected_bytes) || !read_file(argv[2], actual_bytes)) {
    std::fprintf(stderr, "ring: cannot read the inputs\n");
    return 2;
  }
  std::vector<Record> expected = split_records(expected_bytes);
  std::vector<Record> actual = split_records(actual_bytes);

  // Compare record by record and stop at the first difference
  std::size_t count = std::min(expected.size(), actual.size());
  for (std::size_t i = 0; i < count; i++) {
    Fields e = fields(expected[i]);
    Fields a = fields(actual[i]);
    bool same = expected[i].size() == actual[i].size();
    for (std::size_t w = 0; same && w < expected[i].size(); w++) same = expected[i][w].b == actual[i][w].b;
    if (same) continue;
    std::printf("ring: record %zu differs (kind %u)\n", i, record_kind(expected[i][0]));
    std::size_t n = std::max(e.size(), a.size());
    unsigned shown = 0;
    for (std::size_t k = 0; k < n && shown < 20; k++) {
      std::string name = k < e.size() ? e[k].first : a[k].first;
      std::string ev = k < e.size() ? e[k].second : "(none)";
      std::string av = k < a.size() ? a[k].second : "(none)";
      if (k < e.size() && k < a.size() && e[k].first != a[k].first) {
        std::printf("ring:   field lists part at %s / %s\n", e[k].first.c_str(), a[k].first.c_str());
        break;
      }
      if (ev != av) {
        std::printf("ring:   %s expected %s, got %s\n", name.c_str(), ev.c_str(), av.c_str());
        shown++;
      }
    }
    if (shown == 0) std::printf("ring:   reserved bits differ\n");
    return 1;
  }
  if (expected.size() != actual.size()) {
    std::printf("ring: %zu records expected, %zu found\n", expected.size(), actual.size());
    return 1;
  }
  std::printf("ring: %zu records equal\n", expected.size());
  return 0;
}
