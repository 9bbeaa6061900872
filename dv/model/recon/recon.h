// Reconstruction half of the reference model
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../records.h"

namespace ntv {

// One 8-bit plane, untiled
struct Plane {
  int width = 0;
  int height = 0;
  std::vector<uint8_t> samples;

  void resize(int w, int h, uint8_t fill = 0);
  uint8_t at(int x, int y) const { return samples[size_t(y) * width + x]; }
  uint8_t& at(int x, int y) { return samples[size_t(y) * width + x]; }
  uint8_t clamped(int x, int y) const;
};

// A decoded frame in 4:2:0 (chroma planes are filled with 128 for 4:0:0)
struct Frame {
  int width_mbs = 0;
  int height_mbs = 0;
  Plane luma;
  Plane cb;
  Plane cr;

  void resize(int mbs_x, int mbs_y);
};

// Motion of one 4x4 block; ref_pic is the picture identity used by bS
struct BlockMotion {
  std::array<int, 2> ref_idx{{-1, -1}};
  std::array<Mv, 2> mv{};
  std::array<int, 2> ref_pic{{-1, -1}};
  std::array<int, 2> ref_serial{{-1, -1}};
};

// Everything later macroblocks and deblocking need from one macroblock
struct MbState {
  bool decoded = false;
  int slice = -1;
  bool intra = false;
  bool pcm = false;
  bool transform_8x8 = false;
  int qp = 0;
  uint8_t mb_class = MB_P_SKIP;
  uint8_t emap = EMAP_DECODED;
  bool field = false;  // field macroblock of an MBAFF frame
  uint16_t nonzero = 0;  // luma 4x4 blocks with coefficients, raster order
  std::array<BlockMotion, 16> blocks{};  // raster order of 4x4 blocks
};

// Model output of one picture
struct PictureResult {
  PicRec pic;
  Frame before_deblock;
  Frame after_deblock;
  std::vector<MbState> mbs;
  std::vector<uint8_t> emap;
  EndRec end;
  bool aborted = false;
  std::vector<std::string> errors;
};

class Recon {
 public:
  // Called once per picture after its end (or abort) record
  std::function<void(const PictureResult&)> on_picture;

  // Feed one record exactly as it sits in the ring
  void record(const Record& rec);

  void picture(const PicRec& pic);
  void slice(const SliceRec& slice);
  void macroblock(const MbRec& mb);
  void conceal(const ConcealRec& run);
  void end(const EndRec& end);

  // Pictures kept per DPB slot after deblocking
  const Frame* slot_frame(int slot) const;
  const std::vector<MbState>* slot_motion(int slot) const;

  // Error map of a slot, one byte per frame macroblock in raster order
  const std::vector<uint8_t>* slot_emap(int slot) const;

  // Errors the model found in its input (unsupported or inconsistent records)
  const std::vector<std::string>& errors() const { return current_.errors; }

 private:
  struct SliceState {
    SliceRec rec;
    int index = 0;
  };

  struct Partition {
    int x = 0;
    int y = 0;
    int width = 16;
    int height = 16;
    int pred_width = 16;
    int pred = PRED_L0;
    int first_block = 0;  // luma4x4BlkIdx holding the MVD
    int part8x8 = 0;
  };

  struct Neighbor {
    bool available = false;
    int ref_idx = -1;
    Mv mv{};
  };

  // Macroblock reconstruction
  void reconstruct(const MbRec& mb, int emap);
  void intra_luma(const MbRec& mb, MbState& state);
  void intra_chroma(const MbRec& mb);
  void inter_prediction(const MbRec& mb, MbState& state);
  void luma_residual_inter(const MbRec& mb);
  void chroma_residual(const MbRec& mb, bool intra);
  void add_block(Plane& plane, int x0, int y0, int size, const int* pred,
                 const int* residual);

  // Motion vector prediction
  std::vector<Partition> partitions(const MbRec& mb) const;
  Neighbor neighbor_motion(int list, int x, int y, int mb_x, int mb_y,
                           const std::array<bool, 16>& done,
                           const std::array<BlockMotion, 16>& current) const;
  Mv predict_mv(int list, int ref_idx, const Partition& part, int mb_x,
                int mb_y, const std::array<bool, 16>& done,
                const std::array<BlockMotion, 16>& current, int shape) const;
  Mv skip_mv(int mb_x, int mb_y) const;
  void direct_motion(int mb_x, int mb_y, int mask, std::array<BlockMotion, 16>& motion,
                     std::array<bool, 16>& done);
  void resolve_reference(int list, int mb_addr, BlockMotion& block);
  const RefEntry* reference_entry(int list, int ref_idx) const;
  void predict_partition(const Partition& part, int mb_x, int mb_y,
                         const BlockMotion& motion);

  // Neighbors for intra prediction
  bool mb_available(int mb_x, int mb_y, bool for_intra) const;
  bool luma_sample_available(int mb_x, int mb_y, int x, int y,
                             int current_order, int block_size) const;

  // Deblocking
  void deblock();
  void deblock_mb(int mb_x, int mb_y);
  void deblock_mbaff_mb(int pair, int bottom);
  int boundary_strength(const MbState& p, int p_block, const MbState& q,
                        int q_block, bool mb_edge, bool vertical) const;

  // MBAFF frames
  void reconstruct_pair_member(const MbRec& mb, int emap);
  void direct_motion_mbaff(int mb_x, int mb_y, int mask, std::array<BlockMotion, 16>& motion,
                           std::array<bool, 16>& done);
  bool mbaff_available(int view_x, int view_y, bool for_intra, int left_row = -1) const;
  int mbaff_locate(int x, int y, int& block_x, int& block_y) const;
  bool pair_usable(int pair) const;
  bool above_from_field_top() const;

  // Field pictures
  const Frame* reference_frame(const RefEntry& entry);
  const std::vector<MbState>* colocated_motion(const RefEntry& entry) const;
  int current_poc() const;

  const std::array<int, 16>& scaling4(int list) const;
  const std::array<int, 64>& scaling8(int list) const;

  PictureResult current_;
  bool in_picture_ = false;
  bool field_ = false;
  int parity_ = FIELD_FRAME;
  int height_mbs_ = 0;
  std::map<int, Frame> field_views_;
  std::map<int, std::vector<MbState>> field_motion_;
  bool mbaff_ = false;
  bool mb_field_ = false;
  int state_index_ = 0;  // raster index of the macroblock being reconstructed
  int pair_ = 0;         // its pair in an MBAFF frame
  mutable std::array<RefEntry, 2> field_entry_{};
  bool concealing_ = false;
  RefEntry conceal_ref_;
  int last_qp_ = 0;
  std::vector<SliceState> slices_;
  std::array<std::array<int, 16>, 6> scaling4_{};
  std::array<std::array<int, 64>, 2> scaling8_{};
  std::map<int, Frame> slot_frames_;
  std::map<int, std::vector<MbState>> slot_motion_;
  std::map<int, std::vector<uint8_t>> slot_emaps_;
};

// Read a whole ring byte stream and feed every record to a model
void feed_ring(Recon& recon, const std::vector<uint8_t>& bytes);

}  // namespace ntv
