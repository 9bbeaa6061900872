// Parameter sets and slice headers
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "bitstream.h"

namespace ntv {

// Syntax element trace, one list of (name, value) per NAL unit
struct Trace {
  bool enabled = false;
  std::vector<std::pair<std::string, int64_t>> elements;
  void add(const char* name, int64_t value) {
    if (enabled) elements.emplace_back(name, value);
  }
};

// Reader that records every element it reads
class SyntaxReader {
 public:
  SyntaxReader(BitReader& bits, Trace* trace) : bits_(bits), trace_(trace) {}
  unsigned u(unsigned n, const char* name);
  bool flag(const char* name) { return u(1, name) != 0; }
  uint32_t ue(const char* name, uint32_t max = 0xFFFFFFFEu);
  int32_t se(const char* name, int32_t min = INT32_MIN, int32_t max = INT32_MAX);
  BitReader& bits() { return bits_; }

 private:
  BitReader& bits_;
  Trace* trace_;
};

using ScalingList4 = std::array<uint8_t, 16>;
using ScalingList8 = std::array<uint8_t, 64>;

// Scaling lists in raster order after the fall-back rules
struct ScalingMatrices {
  std::array<ScalingList4, 6> list4;
  std::array<ScalingList8, 2> list8;
};

struct Sps {
  bool valid = false;
  bool usable = false;
  std::string unusable_reason;
  unsigned profile_idc = 0;
  unsigned constraint_flags = 0;
  unsigned level_idc = 0;
  unsigned id = 0;
  unsigned chroma_format_idc = 1;
  unsigned bit_depth_luma = 8;
  unsigned bit_depth_chroma = 8;
  bool qpprime_y_zero_transform_bypass = false;
  bool seq_scaling_matrix_present = false;
  ScalingMatrices scaling;  // resolved with rule A
  unsigned log2_max_frame_num = 4;
  unsigned poc_type = 0;
  unsigned log2_max_poc_lsb = 4;
  bool delta_pic_order_always_zero = false;
  int32_t offset_for_non_ref_pic = 0;
  int32_t offset_for_top_to_bottom_field = 0;
  std::vector<int32_t> offset_for_ref_frame;
  unsigned max_num_ref_frames = 0;
  bool gaps_allowed = false;
  unsigned width_mbs = 0;
  unsigned height_map_units = 0;
  bool frame_mbs_only = true;
  bool mbaff = false;
  bool direct_8x8_inference = false;
  bool cropping = false;
  unsigned crop_left = 0, crop_right = 0, crop_top = 0, crop_bottom = 0;
  bool vui_present = false;
  bool bitstream_restriction = false;
  unsigned max_num_reorder_frames = 0;
  unsigned max_dec_frame_buffering = 0;

  unsigned frame_height_mbs() const { return height_map_units * (frame_mbs_only ? 1 : 2); }
  // DPB size in frames from max_dec_frame_buffering or the level limit
  unsigned dpb_frames() const;
};

struct Pps {
  bool valid = false;
  bool usable = false;
  std::string unusable_reason;
  unsigned id = 0;
  unsigned sps_id = 0;
  bool entropy_coding_mode = false;
  bool bottom_field_pic_order_in_frame_present = false;
  unsigned num_slice_groups = 1;
  unsigned num_ref_idx_l0_default = 1;
  unsigned num_ref_idx_l1_default = 1;
  bool weighted_pred = false;
  unsigned weighted_bipred_idc = 0;
  int pic_init_qp = 26;
  int pic_init_qs = 26;
  int chroma_qp_index_offset = 0;
  bool deblocking_filter_control_present = false;
  bool constrained_intra_pred = false;
  bool redundant_pic_cnt_present = false;
  bool transform_8x8_mode = false;
  bool pic_scaling_matrix_present = false;
  int second_chroma_qp_index_offset = 0;

  // Lists as sent; resolved against the SPS when a slice activates both
  std::array<bool, 8> list_present{};
  std::array<bool, 8> use_default{};
  std::array<ScalingList4, 6> raw4{};
  std::array<ScalingList8, 2> raw8{};
};

struct ListModification {
  unsigned idc = 3;
  unsigned value = 0;
};

struct Mmco {
  unsigned op = 0;
  unsigned difference_of_pic_nums_minus1 = 0;
  unsigned long_term_pic_num = 0;
  unsigned long_term_frame_idx = 0;
  unsigned max_long_term_frame_idx_plus1 = 0;
};

struct WeightTable {
  unsigned luma_log2_denom = 0;
  unsigned chroma_log2_denom = 0;
  // [list][ref]: weight, offset; chroma [cb/cr]
  struct Entry {
    bool luma_flag = false;
    bool chroma_flag = false;
    int luma_weight = 1;
    int luma_offset = 0;
    int chroma_weight[2] = {1, 1};
    int chroma_offset[2] = {0, 0};
  };
  std::array<std::array<Entry, 32>, 2> entries{};
};

struct SliceHeader {
  unsigned nal_ref_idc = 0;
  unsigned nal_unit_type = 0;
  bool idr = false;
  unsigned first_mb = 0;
  unsigned slice_type_raw = 0;
  unsigned slice_type = 2;  // 0 P, 1 B, 2 I as in ntv_pkg
  unsigned pps_id = 0;
  unsigned frame_num = 0;
  bool field_pic = false;
  bool bottom_field = false;
  unsigned idr_pic_id = 0;
  unsigned poc_lsb = 0;
  int32_t delta_poc_bottom = 0;
  int32_t delta_poc[2] = {0, 0};
  unsigned redundant_pic_cnt = 0;
  bool direct_spatial = false;
  unsigned num_ref_idx_active[2] = {0, 0};
  bool modification_flag[2] = {false, false};
  std::vector<ListModification> modifications[2];
  WeightTable weights;
  bool has_weights = false;
  bool no_output_of_prior_pics = false;
  bool long_term_reference = false;
  bool adaptive_marking = false;
  std::vector<Mmco> mmcos;
  unsigned cabac_init_idc = 0;
  int slice_qp = 26;
  unsigned disable_deblocking = 0;
  int alpha_offset_div2 = 0;
  int beta_offset_div2 = 0;
  std::size_t data_bit_offset = 0;  // first bit of slice_data in the RBSP

  bool mbaff(const Sps& sps) const { return sps.mbaff && !field_pic; }
  bool has_mmco5() const {
    for (const Mmco& m : mmcos)
      if (m.op == 5) return true;
    return false;
  }
};

struct ParamStore {
  std::array<Sps, 32> sps{};
  std::array<Pps, 256> pps{};
};

// Parsers; each throws SyntaxError on a range error or a read past the end
Sps parse_sps(const NalUnit& nal, Trace* trace);
Pps parse_pps(const NalUnit& nal, const ParamStore& store, Trace* trace);
SliceHeader parse_slice_header(const NalUnit& nal, const ParamStore& store, Trace* trace);

// Scaling matrices for a slice after fall-back rules A and B
ScalingMatrices resolve_scaling(const Sps& sps, const Pps& pps);

// Scans, raster index per scan position
extern const uint8_t kZigzag4x4[16];
extern const uint8_t kField4x4[16];
extern const uint8_t kZigzag8x8[64];
extern const uint8_t kField8x8[64];

}  // namespace ntv
