// Reconstruction half of the reference model
#include "recon.h"

#include <algorithm>
#include <cstdlib>

#include "ntv_recon_dpi.h"

namespace ntv {

namespace {

int clip_pixel(int value) { return value < 0 ? 0 : (value > 255 ? 255 : value); }

// Position of a luma4x4BlkIdx inside the macroblock (6.4.3)
int block_x(int block) { return ((block >> 2) & 1) * 8 + (block & 1) * 4; }
int block_y(int block) { return ((block >> 3) & 1) * 8 + ((block >> 1) & 1) * 4; }
int raster_of_block(int block) { return (block_y(block) / 4) * 4 + block_x(block) / 4; }

int block_of_raster(int raster) {
  int x = (raster & 3) * 4;
  int y = (raster >> 2) * 4;
  return ((y / 8) * 2 + x / 8) * 4 + ((y % 8) / 4) * 2 + (x % 8) / 4;
}

int median3(int a, int b, int c) { return std::max(std::min(a, b), std::min(std::max(a, b), c)); }

int picture_order(const RefEntry& entry) {
  if (entry.parity == FIELD_TOP) return entry.poc_top;
  if (entry.parity == FIELD_BOTTOM) return entry.poc_bottom;
  return std::min(entry.poc_top, entry.poc_bottom);
}

// Shapes that use the directional predictors of 8.4.1.3
enum Shape { SHAPE_MEDIAN, SHAPE_16X8_TOP, SHAPE_16X8_BOTTOM, SHAPE_8X16_LEFT, SHAPE_8X16_RIGHT };

}  // namespace

void Plane::resize(int w, int h, uint8_t fill) {
  width = w;
  height = h;
  samples.assign(size_t(w) * h, fill);
}

uint8_t Plane::clamped(int x, int y) const {
  x = std::min(std::max(x, 0), width - 1);
  y = std::min(std::max(y, 0), height - 1);
  return at(x, y);
}

void Frame::resize(int mbs_x, int mbs_y) {
  width_mbs = mbs_x;
  height_mbs = mbs_y;
  luma.resize(mbs_x * 16, mbs_y * 16);
  cb.resize(mbs_x * 8, mbs_y * 8, 128);
  cr.resize(mbs_x * 8, mbs_y * 8, 128);
}

// Record dispatch

void Recon::record(const Record& rec) {
  if (rec.empty()) return;
  switch (record_kind(rec[0])) {
    case REC_PIC: {
      PicRec pic;
      if (unpack_pic(rec, pic)) {
        picture(pic);
        return;
      }
      break;
    }
    case REC_SLICE: {
      SliceRec slice_rec;
      if (unpack_slice(rec, slice_rec)) {
        slice(slice_rec);
        return;
      }
      break;
    }
    case REC_MB: {
      MbRec mb;
      if (unpack_mb(rec, mb)) {
        macroblock(mb);
        return;
      }
      break;
    }
    case REC_CONCEAL: {
      ConcealRec run;
      if (unpack_conceal(rec, run)) {
        conceal(run);
        return;
      }
      break;
    }
    case REC_END:
    case REC_ABORT: {
      EndRec end_rec;
      if (unpack_end(rec, end_rec)) {
        end_rec.abort = record_kind(rec[0]) == REC_ABORT;
        end(end_rec);
        return;
      }
      break;
    }
    default:
      break;
  }
  current_.errors.push_back("record of kind " + std::to_string(record_kind(rec[0])) +
                            " does not unpack");
}

void Recon::picture(const PicRec& pic) {
  current_ = PictureResult();
  current_.pic = pic;
  field_ = pic.structure != FIELD_FRAME;
  parity_ = pic.structure;
  height_mbs_ = field_ ? pic.height_mbs / 2 : pic.height_mbs;
  current_.before_deblock.resize(pic.width_mbs, height_mbs_);
  current_.mbs.assign(size_t(pic.width_mbs) * height_mbs_, MbState());
  current_.emap.assign(current_.mbs.size(), EMAP_CONCEALED);
  slices_.clear();
  field_views_.clear();
  in_picture_ = true;
  last_qp_ = 0;
  mbaff_ = pic.mbaff;
  mb_field_ = false;
}

void Recon::slice(const SliceRec& slice_rec) {
  SliceState state;
  state.rec = slice_rec;
  state.index = int(slices_.size());
  slices_.push_back(state);
  last_qp_ = slice_rec.slice_qp;
  for (int list = 0; list < 6; list++)
    for (int i = 0; i < 16; i++) scaling4_[list][i] = slice_rec.scaling4[list][i];
  for (int list = 0; list < 2; list++)
    for (int i = 0; i < 64; i++) scaling8_[list][i] = slice_rec.scaling8[list][i];
}

const std::array<int, 16>& Recon::scaling4(int list) const { return scaling4_[list]; }
const std::array<int, 64>& Recon::scaling8(int list) const { return scaling8_[list]; }

void Recon::macroblock(const MbRec& mb) {
  if (!in_picture_ || slices_.empty()) {
    current_.errors.push_back("macroblock record outside a slice");
    return;
  }
  if (mb.mb_addr >= current_.mbs.size()) {
    current_.errors.push_back("macroblock address " + std::to_string(mb.mb_addr) +
                              " outside the picture");
    return;
  }
  reconstruct(mb, mb.emap);
}

// Macroblock reconstruction

void Recon::reconstruct(const MbRec& mb, int emap) {
  if (mbaff_) {
    reconstruct_pair_member(mb, emap);
    return;
  }
  state_index_ = mb.mb_addr;
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  MbState& state = current_.mbs[state_index_];
  state = MbState();
  state.slice = slices_.empty() ? -1 : slices_.back().index;
  state.mb_class = mb.mb_class;
  state.transform_8x8 = mb.mb_class == MB_I8X8 || (mb.mb_class >= MB_INTER && mb.transform_8x8);
  state.emap = uint8_t(emap);
  state.intra = mb.mb_class <= MB_IPCM;
  state.pcm = mb.mb_class == MB_IPCM;
  state.qp = state.pcm ? 0 : mb.qp;
  state.field = mbaff_ && mb_field_;

  // Luma coefficients mark their blocks for bS 2
  for (const CoefPair& pair : mb.coefs) {
    if (pair.block >= 16 || pair.level == 0) continue;
    if (state.transform_8x8) {
      int first = (pair.block / 4) * 4;
      for (int k = 0; k < 4; k++) state.nonzero |= uint16_t(1u << raster_of_block(first + k));
    } else {
      state.nonzero |= uint16_t(1u << raster_of_block(pair.block));
    }
  }

  Frame& frame = current_.before_deblock;
  bool chroma = current_.pic.chroma_format != 0;
  if (state.pcm) {
    for (int i = 0; i < 256; i++) frame.luma.at(mb_x * 16 + i % 16, mb_y * 16 + i / 16) = mb.pcm[i];
    if (chroma) {
      for (int i = 0; i < 64; i++) {
        frame.cb.at(mb_x * 8 + i % 8, mb_y * 8 + i / 8) = mb.pcm[256 + i];
        frame.cr.at(mb_x * 8 + i % 8, mb_y * 8 + i / 8) = mb.pcm[320 + i];
      }
    }
  } else if (state.intra) {
    intra_luma(mb, state);
    if (chroma) {
      intra_chroma(mb);
      chroma_residual(mb, true);
    }
  } else {
    inter_prediction(mb, state);
    luma_residual_inter(mb);
    if (chroma) chroma_residual(mb, false);
  }

  state.decoded = true;
  current_.emap[state_index_] = uint8_t(emap);
  last_qp_ = state.qp;
}

// Macroblocks of MBAFF frames

// A field macroblock is reconstructed in a half-height view of its parity, where the neighbouring
// samples of Table 6-4 sit at their geometric places, and its rows are then written back.
void Recon::reconstruct_pair_member(const MbRec& mb, int emap) {
  int width = current_.pic.width_mbs;
  pair_ = mb.mb_addr / 2;
  int mb_x = pair_ % width;
  int mb_y = (pair_ / width) * 2 + (mb.mb_addr & 1);
  bool field = emap != EMAP_CONCEALED && mb.field;
  MbRec view = mb;
  view.mb_addr = uint16_t(field ? (pair_ / width) * width + mb_x : mb_y * width + mb_x);
  mb_field_ = field;

  // Frame macroblocks work on the frame itself
  int bottom = mb.mb_addr & 1;
  int saved_height = height_mbs_;
  bool saved_field = field_;
  int saved_parity = parity_;
  Frame frame_view;
  if (field) {
    frame_view.resize(width, current_.pic.height_mbs / 2);
    for (int plane = 0; plane < 3; plane++) {
      const Plane& source = plane == 0 ? current_.before_deblock.luma
                                       : (plane == 1 ? current_.before_deblock.cb : current_.before_deblock.cr);
      Plane& target = plane == 0 ? frame_view.luma : (plane == 1 ? frame_view.cb : frame_view.cr);
      for (int y = 0; y < target.height; y++)
        for (int x = 0; x < target.width; x++) target.at(x, y) = source.at(x, 2 * y + bottom);
    }
    std::swap(current_.before_deblock, frame_view);
    height_mbs_ = current_.pic.height_mbs / 2;
    field_ = true;
    parity_ = bottom ? FIELD_BOTTOM : FIELD_TOP;
  }

  // The body below indexes its state by state_index_ and its samples by the view address
  state_index_ = mb_y * width + mb_x;

  // A concealed bottom macroblock under a decoded field top macroblock is built as a frame
  // macroblock at frame lines 16 to 31, then placed in the odd lines of its field pair
  const MbState& pair_top = current_.mbs[state_index_ - (bottom ? width : 0)];
  bool split = bottom && !field && emap == EMAP_CONCEALED && pair_top.decoded && pair_top.field;
  Frame saved_lines;
  if (split) saved_lines = current_.before_deblock;
  int view_x = mb_x;
  int view_y = field ? pair_ / width : mb_y;
  MbState& state = current_.mbs[state_index_];
  state = MbState();
  state.slice = slices_.empty() ? -1 : slices_.back().index;
  state.mb_class = view.mb_class;
  state.transform_8x8 = view.mb_class == MB_I8X8 || (view.mb_class >= MB_INTER && view.transform_8x8);
  state.emap = uint8_t(emap);
  state.intra = view.mb_class <= MB_IPCM;
  state.pcm = view.mb_class == MB_IPCM;
  state.qp = state.pcm ? 0 : view.qp;
  state.field = field;
  for (const CoefPair& pair : view.coefs) {
    if (pair.block >= 16 || pair.level == 0) continue;
    if (state.transform_8x8) {
      int first = (pair.block / 4) * 4;
      for (int k = 0; k < 4; k++) state.nonzero |= uint16_t(1u << raster_of_block(first + k));
    } else {
      state.nonzero |= uint16_t(1u << raster_of_block(pair.block));
    }
  }
  Frame& target = current_.before_deblock;
  bool chroma = current_.pic.chroma_format != 0;
  if (state.pcm) {
    for (int i = 0; i < 256; i++) target.luma.at(view_x * 16 + i % 16, view_y * 16 + i / 16) = view.pcm[i];
    if (chroma) {
      for (int i = 0; i < 64; i++) {
        target.cb.at(view_x * 8 + i % 8, view_y * 8 + i / 8) = view.pcm[256 + i];
        target.cr.at(view_x * 8 + i % 8, view_y * 8 + i / 8) = view.pcm[320 + i];
      }
    }
  } else if (state.intra) {
    intra_luma(view, state);
    if (chroma) {
      intra_chroma(view);
      chroma_residual(view, true);
    }
  } else {
    inter_prediction(view, state);
    luma_residual_inter(view);
    if (chroma) chroma_residual(view, false);
  }
  state.decoded = true;
  current_.emap[state_index_] = uint8_t(emap);
  last_qp_ = state.qp;

  // Move the rows of a split pair's bottom macroblock to the odd lines, row r to pair line 2r + 1
  if (split) {
    for (int plane = 0; plane < 3; plane++) {
      int size = plane == 0 ? 16 : 8;
      Plane& built = plane == 0 ? current_.before_deblock.luma
                                : (plane == 1 ? current_.before_deblock.cb : current_.before_deblock.cr);
      const Plane& before = plane == 0 ? saved_lines.luma : (plane == 1 ? saved_lines.cb : saved_lines.cr);
      int pair_row0 = (pair_ / width) * 2 * size;
      std::vector<uint8_t> rows(size_t(size) * size);
      for (int y = 0; y < size; y++)
        for (int x = 0; x < size; x++) rows[size_t(y) * size + x] = built.at(mb_x * size + x, pair_row0 + size + y);
      for (int y = size; y < 2 * size; y++)
        for (int x = 0; x < size; x++) built.at(mb_x * size + x, pair_row0 + y) = before.at(mb_x * size + x, pair_row0 + y);
      for (int y = 0; y < size; y++)
        for (int x = 0; x < size; x++) built.at(mb_x * size + x, pair_row0 + 2 * y + 1) = rows[size_t(y) * size + x];
    }
  }

  // Write the field macroblock back into its rows of the frame
  if (field) {
    std::swap(current_.before_deblock, frame_view);
    for (int plane = 0; plane < 3; plane++) {
      int size = plane == 0 ? 16 : 8;
      const Plane& source = plane == 0 ? frame_view.luma : (plane == 1 ? frame_view.cb : frame_view.cr);
      Plane& frame_plane = plane == 0 ? current_.before_deblock.luma
                                      : (plane == 1 ? current_.before_deblock.cb : current_.before_deblock.cr);
      for (int y = 0; y < size; y++)
        for (int x = 0; x < size; x++)
          frame_plane.at(view_x * size + x, 2 * (view_y * size + y) + bottom) =
              source.at(view_x * size + x, view_y * size + y);
    }
    height_mbs_ = saved_height;
    field_ = saved_field;
    parity_ = saved_parity;
  }
  mb_field_ = false;
}

// Direct prediction of a macroblock of an MBAFF frame, of a field picture whose co-located
// picture is a frame, or of a frame picture whose co-located picture is a field pair (8.4.1.2). The co-located macroblock and its block rows follow Table 8-6, and
// the vertical vector is scaled between frame and field macroblocks. Every interlaced stream has
// direct_8x8_inference_flag set, so the corner blocks of the 8x8 quadrants are used. A co-located
// field pair is addressed as the field macroblocks of its frame rows, row 2y + parity.
void Recon::direct_motion_mbaff(int mb_x, int mb_y, int mask, std::array<BlockMotion, 16>& motion,
                                std::array<bool, 16>& done) {
  const SliceRec& slice_rec = slices_.back().rec;
  int width = current_.pic.width_mbs;
  const RefEntry& col_entry = slice_rec.list[1][0];
  bool cur_field = mbaff_ ? mb_field_ : field_;
  int raster_x = mbaff_ ? state_index_ % width : mb_x;
  int raster_y = mbaff_ ? state_index_ / width : (field_ ? 2 * mb_y + (parity_ == FIELD_BOTTOM ? 1 : 0) : mb_y);
  int report = mbaff_ ? state_index_ : mb_y * width + mb_x;

  // Co-located frame, or the two fields of a co-located field pair
  std::size_t frame_mbs = std::size_t(width) * current_.pic.height_mbs;
  const std::vector<MbState>* col_frame = slot_motion(col_entry.slot);
  const std::vector<MbState>* col_fields[2] = {nullptr, nullptr};
  for (int parity = 0; parity < 2; parity++) {
    auto found = field_motion_.find(col_entry.slot * 4 + (parity ? FIELD_BOTTOM : FIELD_TOP));
    if (found != field_motion_.end() && found->second.size() == frame_mbs / 2) col_fields[parity] = &found->second;
  }
  bool use_frame = col_frame != nullptr && col_frame->size() == frame_mbs;
  bool use_fields = !use_frame && col_fields[0] != nullptr && col_fields[1] != nullptr;
  if (slice_rec.num_ref_l1 == 0 || !col_entry.valid || (!use_frame && !use_fields)) {
    current_.errors.push_back("macroblock " + std::to_string(report) +
                              " has no co-located picture for direct prediction");
    return;
  }
  auto col_state = [&](int row) -> const MbState& {
    if (use_frame) return (*col_frame)[std::size_t(row) * width + raster_x];
    return (*col_fields[row & 1])[std::size_t(row >> 1) * width + raster_x];
  };
  // A co-located pair takes the field decoding flag of its top macroblock, also when its
  // bottom macroblock was concealed as a frame macroblock
  auto col_is_field = [&](int row) { return use_fields || col_state(row & ~1).field; };
  bool col_field = col_is_field(raster_y);

  // Field of a field co-located pair nearest in order to a frame macroblock
  int cur_poc = current_poc();
  int col_parity =
      std::abs(int(col_entry.poc_top) - cur_poc) >= std::abs(int(col_entry.poc_bottom) - cur_poc) ? 1 : 0;

  struct ColBlock {
    bool intra = true;
    int ref_idx = -1;
    Mv mv;
    int serial = -1;
    int parity = FIELD_FRAME;
    bool field = false;
  };
  auto col_block = [&](int x8, int y8) {
    int row = raster_y;
    int block_row = y8 * 3;
    if (col_field && !cur_field) {
      row = (raster_y & ~1) + col_parity;
      block_row = 2 * (raster_y & 1) + y8;
    } else if (!col_field && cur_field) {
      row = (raster_y & ~1) + y8;
      block_row = 2 * y8;
    }
    const MbState& col = col_state(row);
    ColBlock out;
    out.field = col_is_field(row);
    if (!col.decoded || col.intra) return out;
    const BlockMotion& block = col.blocks[block_row * 4 + x8 * 3];
    int list = block.ref_idx[0] >= 0 ? 0 : 1;
    out.intra = false;
    out.ref_idx = block.ref_idx[list];
    out.mv = block.mv[list];
    out.serial = block.ref_serial[list];
    out.parity = block.ref_pic[list] & 3;
    return out;
  };

  // Spatial direct: references and predictors from the macroblock neighbours
  int spatial_ref[2] = {-1, -1};
  Mv spatial_mv[2];
  bool zero_prediction = false;
  if (slice_rec.direct_spatial) {
    std::array<bool, 16> outside{};
    std::array<BlockMotion, 16> none{};
    Partition whole;
    for (int list = 0; list < 2; list++) {
      Neighbor a = neighbor_motion(list, -1, 0, mb_x, mb_y, outside, none);
      Neighbor b = neighbor_motion(list, 0, -1, mb_x, mb_y, outside, none);
      Neighbor c = neighbor_motion(list, 16, -1, mb_x, mb_y, outside, none);
      if (!c.available) c = neighbor_motion(list, -1, -1, mb_x, mb_y, outside, none);
      auto min_positive = [](int x, int y) { return (x >= 0 && y >= 0) ? std::min(x, y) : std::max(x, y); };
      spatial_ref[list] = min_positive(a.ref_idx, min_positive(b.ref_idx, c.ref_idx));
    }
    if (spatial_ref[0] < 0 && spatial_ref[1] < 0) {
      spatial_ref[0] = 0;
      spatial_ref[1] = 0;
      zero_prediction = true;
    }
    for (int list = 0; list < 2; list++) {
      if (spatial_ref[list] >= 0 && !zero_prediction)
        spatial_mv[list] = predict_mv(list, spatial_ref[list], whole, mb_x, mb_y, outside, none, SHAPE_MEDIAN);
    }
  }

  for (int quadrant = 0; quadrant < 4; quadrant++) {
    if (!(mask & (1 << quadrant))) continue;
    ColBlock col = col_block(quadrant & 1, quadrant >> 1);
    BlockMotion block;
    if (slice_rec.direct_spatial) {
      bool col_zero = !col_entry.long_term && !col.intra && col.ref_idx == 0 && col.mv.x >= -1 && col.mv.x <= 1 &&
                      col.mv.y >= -1 && col.mv.y <= 1;
      for (int list = 0; list < 2; list++) {
        if (spatial_ref[list] < 0) continue;
        block.ref_idx[list] = spatial_ref[list];
        bool zero = zero_prediction || (spatial_ref[list] == 0 && col_zero);
        block.mv[list] = zero ? Mv() : spatial_mv[list];
        resolve_reference(list, report, block);
      }
    } else {
      // Temporal direct: find the co-located reference in list 0, then scale
      int ref0 = 0;
      Mv col_mv = col.mv;
      if (col.field && !cur_field) col_mv.y = int16_t(col_mv.y * 2);
      if (!col.field && cur_field) col_mv.y = int16_t(col_mv.y / 2);
      if (!col.intra) {
        ref0 = -1;
        int count = slice_rec.num_ref_l0 * (mbaff_ && mb_field_ ? 2 : 1);
        int target = col.field ? col.parity : parity_;
        for (int i = 0; i < count && ref0 < 0; i++) {
          const RefEntry* entry = reference_entry(0, i);
          if (entry != nullptr && int(entry->serial) == col.serial && (!cur_field || entry->parity == target))
            ref0 = i;
        }
        if (ref0 < 0) {
          current_.errors.push_back("macroblock " + std::to_string(report) +
                                    " co-located reference is not in list 0");
          ref0 = 0;
        }
      } else {
        col_mv = Mv();
      }
      RefEntry pic0 = *reference_entry(0, ref0);
      RefEntry pic1 = *reference_entry(1, 0);
      int td = std::min(std::max(picture_order(pic1) - picture_order(pic0), -128), 127);
      Mv mv0 = col_mv;
      Mv mv1;
      if (td != 0 && !pic0.long_term) {
        int tb = std::min(std::max(current_poc() - picture_order(pic0), -128), 127);
        int tx = (16384 + std::abs(td / 2)) / td;
        int scale = std::min(std::max((tb * tx + 32) >> 6, -1024), 1023);
        mv0.x = int16_t((scale * col_mv.x + 128) >> 8);
        mv0.y = int16_t((scale * col_mv.y + 128) >> 8);
        mv1.x = int16_t(mv0.x - col_mv.x);
        mv1.y = int16_t(mv0.y - col_mv.y);
      }
      block.ref_idx[0] = ref0;
      block.ref_idx[1] = 0;
      block.mv[0] = mv0;
      block.mv[1] = mv1;
      resolve_reference(0, report, block);
      resolve_reference(1, report, block);
    }
    for (int k = 0; k < 4; k++) {
      int raster = ((quadrant >> 1) * 2 + (k >> 1)) * 4 + (quadrant & 1) * 2 + (k & 1);
      motion[raster] = block;
      done[raster] = true;
    }
  }
}

// A pair before the current one in the same slice
bool Recon::pair_usable(int pair) const {
  if (pair < 0 || pair > pair_) return false;
  int width = current_.pic.width_mbs;
  const MbState& top = current_.mbs[(pair / width) * 2 * width + pair % width];
  return top.decoded && !slices_.empty() && top.slice == slices_.back().index;
}

// Availability of a macroblock position of the current view (frame, or the field of the
// current macroblock)
bool Recon::mbaff_available(int view_x, int view_y, bool for_intra, int left_row) const {
  int width = current_.pic.width_mbs;
  int rows = mb_field_ ? current_.pic.height_mbs / 2 : current_.pic.height_mbs;
  if (view_x < 0 || view_y < 0 || view_x >= width || view_y >= rows) return false;
  int pair_y = mb_field_ ? view_y : view_y / 2;
  int pair = pair_y * width + view_x;
  if (pair == pair_) {
    // Only the top frame macroblock above a bottom frame macroblock
    if (mb_field_ || (view_y & 1) != 0 || (state_index_ / width) % 2 == 0) return false;
  } else if (pair > pair_ || !pair_usable(pair)) {
    return false;
  }
  if (!for_intra || slices_.empty() || !slices_.back().rec.constrained_intra) return true;

  // Constrained intra prediction: the macroblock that holds the samples must be intra
  const MbState& top = current_.mbs[pair_y * 2 * width + view_x];
  const MbState& bottom = current_.mbs[(pair_y * 2 + 1) * width + view_x];
  const MbState& own_parity = parity_ == FIELD_BOTTOM ? bottom : top;
  const MbState& own_half = view_y & 1 ? bottom : top;
  int view_row = mb_field_ ? pair_ / width : state_index_ / width;

  // A bottom frame macroblock reads its own top macroblock, also when that one is a field macroblock
  if (pair == pair_) return top.intra;

  // The row above is the last line of the pair above in the current view
  if (view_y < view_row) {
    if (top.field) return (mb_field_ ? own_parity : bottom).intra;
    return (mb_field_ ? bottom : own_half).intra;
  }

  // Left pair; beside a frame pair, the upper eight field lines come from its top macroblock
  if (top.field == mb_field_) return (mb_field_ ? own_parity : own_half).intra;
  if (mb_field_ && left_row >= 0) return (left_row < 8 ? top : bottom).intra;
  return top.intra && bottom.intra;
}

// Neighbouring macroblock of a luma location of the current macroblock, Table 6-4; returns the
// raster index of the macroblock and the 4x4 block, or -1
int Recon::mbaff_locate(int x, int y, int& block_x, int& block_y) const {
  int width = current_.pic.width_mbs;
  bool top = (state_index_ / width) % 2 == 0;
  bool frame = !mb_field_;
  auto raster = [&](int pair, int bottom) { return ((pair / width) * 2 + bottom) * width + pair % width; };
  auto field_pair = [&](int pair) { return current_.mbs[raster(pair, 0)].field; };
  int pair_x = pair_ % width;
  int pair_a = pair_x > 0 ? pair_ - 1 : -1;
  int pair_b = pair_ - width;
  int pair_c = pair_x + 1 < width ? pair_ - width + 1 : -1;
  int pair_d = pair_x > 0 ? pair_ - width - 1 : -1;
  if (!pair_usable(pair_a)) pair_a = -1;
  if (!pair_usable(pair_b)) pair_b = -1;
  if (!pair_usable(pair_c)) pair_c = -1;
  if (!pair_usable(pair_d)) pair_d = -1;
  int index = -1;
  int ym = y;
  if (x < 0 && y < 0) {
    if (frame && top) {
      if (pair_d < 0) return -1;
      index = raster(pair_d, 1);
    } else if (frame) {
      if (pair_a < 0) return -1;
      if (field_pair(pair_a)) {
        index = raster(pair_a, 1);
        ym = (y + 16) >> 1;
      } else {
        index = raster(pair_a, 0);
      }
    } else {
      if (pair_d < 0) return -1;
      if (!top || !field_pair(pair_d)) {
        index = raster(pair_d, 1);
        if (top) ym = 2 * y;
      } else {
        index = raster(pair_d, 0);
      }
    }
  } else if (x < 0) {
    if (pair_a < 0 || y >= 16) return -1;
    bool a_field = field_pair(pair_a);
    if (frame) {
      if (!a_field) {
        index = raster(pair_a, top ? 0 : 1);
      } else {
        index = raster(pair_a, y & 1);
        ym = top ? y >> 1 : (y + 16) >> 1;
      }
    } else if (!a_field) {
      int row = 2 * y + (top ? 0 : 1);
      index = raster(pair_a, row < 16 ? 0 : 1);
      ym = row < 16 ? row : row - 16;
    } else {
      index = raster(pair_a, top ? 0 : 1);
    }
  } else if (x < 16) {
    if (y >= 0) return -1;
    if (frame && !top) {
      index = state_index_ - width;
    } else {
      if (pair_b < 0) return -1;
      if (frame || !top || !field_pair(pair_b)) {
        index = raster(pair_b, 1);
        if (!frame && top) ym = 2 * y;
      } else {
        index = raster(pair_b, 0);
      }
    }
  } else {
    if (y >= 0 || (frame && !top) || pair_c < 0) return -1;
    if (frame || !top || !field_pair(pair_c)) {
      index = raster(pair_c, 1);
      if (!frame && top) ym = 2 * y;
    } else {
      index = raster(pair_c, 0);
    }
  }
  block_x = ((x + 16) % 16) / 4;
  block_y = ((ym + 16) % 16) / 4;
  return index;
}

void Recon::add_block(Plane& plane, int x0, int y0, int size, const int* pred,
                      const int* residual) {
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      plane.at(x0 + x, y0 + y) = uint8_t(clip_pixel(pred[y * size + x] + residual[y * size + x]));
}

bool Recon::mb_available(int mb_x, int mb_y, bool for_intra) const {
  if (mbaff_) return mbaff_available(mb_x, mb_y, for_intra);
  int width = current_.pic.width_mbs;
  int height = height_mbs_;
  if (mb_x < 0 || mb_y < 0 || mb_x >= width || mb_y >= height) return false;
  const MbState& neighbor = current_.mbs[mb_y * width + mb_x];
  if (!neighbor.decoded || slices_.empty() || neighbor.slice != slices_.back().index) return false;
  if (for_intra && slices_.back().rec.constrained_intra && !neighbor.intra) return false;
  return true;
}

bool Recon::luma_sample_available(int mb_x, int mb_y, int x, int y, int current_order,
                                  int block_size) const {
  if (x < 0 && y < 0) return mb_available(mb_x - 1, mb_y - 1, true);
  if (x < 0 && y < 16) return mbaff_ ? mbaff_available(mb_x - 1, mb_y, true, y) : mb_available(mb_x - 1, mb_y, true);
  if (y < 0 && x < 16) return mb_available(mb_x, mb_y - 1, true);
  if (y < 0) return mb_available(mb_x + 1, mb_y - 1, true);
  if (x >= 16 || y >= 16) return false;
  if (block_size == 4) return block_of_raster((y / 4) * 4 + x / 4) < current_order;
  return (y / 8) * 2 + x / 8 < current_order;
}

void Recon::intra_luma(const MbRec& mb, MbState& state) {
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  Plane& luma = current_.before_deblock.luma;
  int base_x = mb_x * 16;
  int base_y = mb_y * 16;
  bool above_in_pair = above_from_field_top();
  auto sample = [&](int x, int y) {
    if (above_in_pair && y == -1 && x >= 0 && x < 16) return int(luma.at(base_x + x, base_y + 14));
    return int(luma.at(base_x + x, base_y + y));
  };
  auto fetch = [&](int x, int y, bool available) { return available ? sample(x, y) : 0; };

  // Gather coefficients by block
  int coef4[16][16] = {};
  int coef8[4][64] = {};
  int dc_coef[16] = {};
  for (const CoefPair& pair : mb.coefs) {
    if (pair.block < 16) {
      if (mb.mb_class == MB_I8X8 && pair.position < 64) {
        coef8[pair.block / 4][pair.position] = pair.level;
      } else if (pair.position < 16) {
        coef4[pair.block][pair.position] = pair.level;
      }
    } else if (pair.block == BLK_LUMA_DC && pair.position < 16) {
      dc_coef[pair.position] = pair.level;
    }
  }
  int qp = state.qp;

  if (mb.mb_class == MB_I4X4) {
    for (int block = 0; block < 16; block++) {
      int x0 = block_x(block);
      int y0 = block_y(block);
      int avail = 0;
      bool left = luma_sample_available(mb_x, mb_y, x0 - 1, y0, block, 4);
      bool top = luma_sample_available(mb_x, mb_y, x0, y0 - 1, block, 4);
      bool top_right = luma_sample_available(mb_x, mb_y, x0 + 4, y0 - 1, block, 4);
      bool top_left = luma_sample_available(mb_x, mb_y, x0 - 1, y0 - 1, block, 4);
      avail |= left ? NTV_AVAIL_LEFT : 0;
      avail |= top ? NTV_AVAIL_TOP : 0;
      avail |= top_right ? NTV_AVAIL_TOP_RIGHT : 0;
      avail |= top_left ? NTV_AVAIL_TOP_LEFT : 0;
      int nb[13];
      nb[0] = fetch(x0 - 1, y0 - 1, top_left);
      for (int i = 0; i < 4; i++) nb[1 + i] = fetch(x0 + i, y0 - 1, top);
      for (int i = 0; i < 4; i++) nb[5 + i] = fetch(x0 + 4 + i, y0 - 1, top_right);
      for (int i = 0; i < 4; i++) nb[9 + i] = fetch(x0 - 1, y0 + i, left);
      int pred[16];
      int residual[16];
      ntv_intra_4x4(mb.intra_modes[block], nb, avail, pred);
      ntv_residual_4x4(coef4[block], qp, scaling4(0).data(), 0, 0, residual);
      add_block(luma, base_x + x0, base_y + y0, 4, pred, residual);
    }
    return;
  }

  if (mb.mb_class == MB_I8X8) {
    for (int block = 0; block < 4; block++) {
      int x0 = (block & 1) * 8;
      int y0 = (block >> 1) * 8;
      bool left = luma_sample_available(mb_x, mb_y, x0 - 1, y0, block, 8);
      bool top = luma_sample_available(mb_x, mb_y, x0, y0 - 1, block, 8);
      bool top_right = luma_sample_available(mb_x, mb_y, x0 + 8, y0 - 1, block, 8);
      bool top_left = luma_sample_available(mb_x, mb_y, x0 - 1, y0 - 1, block, 8);
      int avail = (left ? NTV_AVAIL_LEFT : 0) | (top ? NTV_AVAIL_TOP : 0) |
                  (top_right ? NTV_AVAIL_TOP_RIGHT : 0) | (top_left ? NTV_AVAIL_TOP_LEFT : 0);
      int nb[25];
      nb[0] = fetch(x0 - 1, y0 - 1, top_left);
      for (int i = 0; i < 8; i++) nb[1 + i] = fetch(x0 + i, y0 - 1, top);
      for (int i = 0; i < 8; i++) nb[9 + i] = fetch(x0 + 8 + i, y0 - 1, top_right);
      for (int i = 0; i < 8; i++) nb[17 + i] = fetch(x0 - 1, y0 + i, left);
      int pred[64];
      int scaled[64];
      int residual[64];
      ntv_intra_8x8(mb.intra_modes[block * 4], nb, avail, pred);
      ntv_dequant_8x8(coef8[block], qp, scaling8(0).data(), scaled);
      ntv_itrans_8x8(scaled, residual);
      add_block(luma, base_x + x0, base_y + y0, 8, pred, residual);
    }
    return;
  }

  // Intra 16x16 with its DC transform
  bool left = mb_available(mb_x - 1, mb_y, true);
  bool top = mb_available(mb_x, mb_y - 1, true);
  bool top_left = mb_available(mb_x - 1, mb_y - 1, true);
  int avail = (left ? NTV_AVAIL_LEFT : 0) | (top ? NTV_AVAIL_TOP : 0) |
              (top_left ? NTV_AVAIL_TOP_LEFT : 0);
  int top_row[16];
  int left_column[16];
  for (int i = 0; i < 16; i++) {
    top_row[i] = fetch(i, -1, top);
    left_column[i] = fetch(-1, i, left);
  }
  int corner = fetch(-1, -1, top_left);
  int pred[256];
  ntv_intra_16x16(mb.intra16_mode, top_row, left_column, corner, avail, pred);
  int dc[16];
  ntv_luma_dc(dc_coef, qp, scaling4(0)[0], dc);
  for (int block = 0; block < 16; block++) {
    int x0 = block_x(block);
    int y0 = block_y(block);
    int residual[16];
    int block_pred[16];
    ntv_residual_4x4(coef4[block], qp, scaling4(0).data(), 1, dc[(y0 / 4) * 4 + x0 / 4], residual);
    for (int i = 0; i < 16; i++) block_pred[i] = pred[(y0 + i / 4) * 16 + x0 + i % 4];
    add_block(luma, base_x + x0, base_y + y0, 4, block_pred, residual);
  }
}

void Recon::intra_chroma(const MbRec& mb) {
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  bool left = mb_available(mb_x - 1, mb_y, true);
  bool top = mb_available(mb_x, mb_y - 1, true);
  bool top_left = mb_available(mb_x - 1, mb_y - 1, true);

  // DC prediction decides the left samples per 4x4 block row (8.3.4.1 to 8.3.4.3). Under
  // constrained intra prediction a field macroblock beside a frame pair takes its upper rows from
  // the top macroblock and its lower rows from the bottom one, so each half has its own flag.
  bool left_half[2] = {left, left};
  if (mbaff_ && mb.intra_chroma_mode == 0) {
    left_half[0] = mbaff_available(mb_x - 1, mb_y, true, 0);
    left_half[1] = mbaff_available(mb_x - 1, mb_y, true, 8);
  }
  bool above_in_pair = above_from_field_top();
  for (int component = 0; component < 2; component++) {
    Plane& plane = component == 0 ? current_.before_deblock.cb : current_.before_deblock.cr;
    int base_x = mb_x * 8;
    int base_y = mb_y * 8;
    int above_y = above_in_pair ? base_y + 6 : base_y - 1;
    int top_row[8];
    int left_column[8];
    for (int i = 0; i < 8; i++) {
      top_row[i] = top ? plane.at(base_x + i, above_y) : 0;
      left_column[i] = left_half[i / 4] ? plane.at(base_x - 1, base_y + i) : 0;
    }
    int corner = top_left ? plane.at(base_x - 1, base_y - 1) : 0;
    int pred[2][64];
    for (int half = 0; half < 2; half++) {
      int avail = (left_half[half] ? NTV_AVAIL_LEFT : 0) | (top ? NTV_AVAIL_TOP : 0) |
                  (top_left ? NTV_AVAIL_TOP_LEFT : 0);
      ntv_intra_chroma(mb.intra_chroma_mode, top_row, left_column, corner, avail, pred[half]);
    }
    for (int i = 0; i < 64; i++) plane.at(base_x + i % 8, base_y + i / 8) = uint8_t(pred[i / 32][i]);
  }
}

// A concealed bottom macroblock under a field top macroblock is a frame macroblock whose line
// above, frame line 15 of the pair, belongs to the bottom field and was never written. It takes
// the last row of its top macroblock instead (pair line 30), as the pixel notes specify.
bool Recon::above_from_field_top() const {
  int width = current_.pic.width_mbs;
  if (!mbaff_ || mb_field_ || (state_index_ / width) % 2 == 0) return false;
  return current_.mbs[state_index_ - width].field;
}

void Recon::chroma_residual(const MbRec& mb, bool intra) {
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  const SliceRec& slice_rec = slices_.back().rec;
  int dc_coef[2][4] = {};
  int ac_coef[2][4][16] = {};
  for (const CoefPair& pair : mb.coefs) {
    if (pair.block == BLK_CB_DC || pair.block == BLK_CR_DC) {
      if (pair.position < 4) dc_coef[pair.block - BLK_CB_DC][pair.position] = pair.level;
    } else if (pair.block >= BLK_CB_AC && pair.block < BLK_CR_AC + 4 && pair.position < 16) {
      int component = pair.block >= BLK_CR_AC ? 1 : 0;
      ac_coef[component][(pair.block - BLK_CB_AC) % 4][pair.position] = pair.level;
    }
  }
  for (int component = 0; component < 2; component++) {
    int offset = component == 0 ? slice_rec.chroma_qp_offset : slice_rec.second_chroma_qp_offset;
    int qpc = ntv_chroma_qp(mb.qp, offset);
    const std::array<int, 16>& weight = scaling4((intra ? 1 : 4) + component);
    Plane& plane = component == 0 ? current_.before_deblock.cb : current_.before_deblock.cr;
    int dc[4];
    ntv_chroma_dc(dc_coef[component], qpc, weight[0], dc);
    for (int block = 0; block < 4; block++) {
      int x0 = mb_x * 8 + (block & 1) * 4;
      int y0 = mb_y * 8 + (block >> 1) * 4;
      int residual[16];
      int pred[16];
      ntv_residual_4x4(ac_coef[component][block], qpc, weight.data(), 1, dc[block], residual);
      for (int i = 0; i < 16; i++) pred[i] = plane.at(x0 + i % 4, y0 + i / 4);
      add_block(plane, x0, y0, 4, pred, residual);
    }
  }
}

void Recon::luma_residual_inter(const MbRec& mb) {
  int width = current_.pic.width_mbs;
  int base_x = (mb.mb_addr % width) * 16;
  int base_y = (mb.mb_addr / width) * 16;
  Plane& luma = current_.before_deblock.luma;
  int qp = mb.qp;
  if (current_.mbs[state_index_].transform_8x8) {
    int coef8[4][64] = {};
    for (const CoefPair& pair : mb.coefs)
      if (pair.block < 16 && pair.position < 64) coef8[pair.block / 4][pair.position] = pair.level;
    for (int block = 0; block < 4; block++) {
      int x0 = base_x + (block & 1) * 8;
      int y0 = base_y + (block >> 1) * 8;
      int scaled[64];
      int residual[64];
      int pred[64];
      ntv_dequant_8x8(coef8[block], qp, scaling8(1).data(), scaled);
      ntv_itrans_8x8(scaled, residual);
      for (int i = 0; i < 64; i++) pred[i] = luma.at(x0 + i % 8, y0 + i / 8);
      add_block(luma, x0, y0, 8, pred, residual);
    }
    return;
  }
  int coef4[16][16] = {};
  for (const CoefPair& pair : mb.coefs)
    if (pair.block < 16 && pair.position < 16) coef4[pair.block][pair.position] = pair.level;
  for (int block = 0; block < 16; block++) {
    int x0 = base_x + block_x(block);
    int y0 = base_y + block_y(block);
    int residual[16];
    int pred[16];
    ntv_residual_4x4(coef4[block], qp, scaling4(3).data(), 0, 0, residual);
    for (int i = 0; i < 16; i++) pred[i] = luma.at(x0 + i % 4, y0 + i / 4);
    add_block(luma, x0, y0, 4, pred, residual);
  }
}

// Inter prediction

std::vector<Recon::Partition> Recon::partitions(const MbRec& mb) const {
  std::vector<Partition> parts;
  auto add = [&](int x, int y, int w, int h, int pred_width, int pred, int part8x8) {
    Partition part;
    part.x = x;
    part.y = y;
    part.width = w;
    part.height = h;
    part.pred_width = pred_width;
    part.pred = pred;
    part.part8x8 = part8x8;
    part.first_block = block_of_raster((y / 4) * 4 + x / 4);
    parts.push_back(part);
  };
  if (mb.mb_class == MB_P_SKIP) {
    add(0, 0, 16, 16, 16, PRED_L0, 0);
    return parts;
  }
  switch (mb.part) {
    case PART_16X16:
      add(0, 0, 16, 16, 16, mb.part_pred[0], 0);
      break;
    case PART_16X8:
      add(0, 0, 16, 8, 16, mb.part_pred[0], 0);
      add(0, 8, 16, 8, 16, mb.part_pred[1], 2);
      break;
    case PART_8X16:
      add(0, 0, 8, 16, 8, mb.part_pred[0], 0);
      add(8, 0, 8, 16, 8, mb.part_pred[1], 1);
      break;
    default:
      for (int index = 0; index < 4; index++) {
        int x0 = (index & 1) * 8;
        int y0 = (index >> 1) * 8;
        int pred = mb.sub_pred[index];
        switch (mb.sub_part[index]) {
          case SUB_8X8:
            add(x0, y0, 8, 8, 8, pred, index);
            break;
          case SUB_8X4:
            add(x0, y0, 8, 4, 8, pred, index);
            add(x0, y0 + 4, 8, 4, 8, pred, index);
            break;
          case SUB_4X8:
            add(x0, y0, 4, 8, 4, pred, index);
            add(x0 + 4, y0, 4, 8, 4, pred, index);
            break;
          default:
            for (int k = 0; k < 4; k++) add(x0 + (k & 1) * 4, y0 + (k >> 1) * 4, 4, 4, 4, pred, index);
            break;
        }
      }
      break;
  }
  return parts;
}

Recon::Neighbor Recon::neighbor_motion(int list, int x, int y, int mb_x, int mb_y,
                                       const std::array<bool, 16>& done,
                                       const std::array<BlockMotion, 16>& current) const {
  Neighbor neighbor;
  if (x >= 0 && x < 16 && y >= 0 && y < 16) {
    int raster = (y / 4) * 4 + x / 4;
    if (!done[raster]) return neighbor;
    neighbor.available = true;
    neighbor.ref_idx = current[raster].ref_idx[list];
    if (neighbor.ref_idx >= 0) neighbor.mv = current[raster].mv[list];
    return neighbor;
  }
  if (x >= 16 && y >= 0) return neighbor;
  if (mbaff_) {
    int block_x = 0;
    int block_y = 0;
    int index = mbaff_locate(x, y, block_x, block_y);
    if (index < 0) return neighbor;
    const MbState& state = current_.mbs[index];
    neighbor.available = true;
    if (state.intra) return neighbor;
    const BlockMotion& block = state.blocks[block_y * 4 + block_x];
    neighbor.ref_idx = block.ref_idx[list];
    if (neighbor.ref_idx < 0) return neighbor;
    neighbor.mv = block.mv[list];
    if (mb_field_ && !state.field) {
      neighbor.mv.y = int16_t(neighbor.mv.y / 2);
      neighbor.ref_idx *= 2;
    } else if (!mb_field_ && state.field) {
      neighbor.mv.y = int16_t(neighbor.mv.y * 2);
      neighbor.ref_idx >>= 1;
    }
    return neighbor;
  }
  int nx = mb_x + (x < 0 ? -1 : (x >= 16 ? 1 : 0));
  int ny = mb_y + (y < 0 ? -1 : 0);
  if (!mb_available(nx, ny, false)) return neighbor;
  const MbState& state = current_.mbs[ny * current_.pic.width_mbs + nx];
  neighbor.available = true;
  if (state.intra) return neighbor;
  int raster = (((y + 16) % 16) / 4) * 4 + ((x + 16) % 16) / 4;
  neighbor.ref_idx = state.blocks[raster].ref_idx[list];
  if (neighbor.ref_idx >= 0) neighbor.mv = state.blocks[raster].mv[list];
  return neighbor;
}

Mv Recon::predict_mv(int list, int ref_idx, const Partition& part, int mb_x, int mb_y,
                     const std::array<bool, 16>& done,
                     const std::array<BlockMotion, 16>& current, int shape) const {
  Neighbor a = neighbor_motion(list, part.x - 1, part.y, mb_x, mb_y, done, current);
  Neighbor b = neighbor_motion(list, part.x, part.y - 1, mb_x, mb_y, done, current);
  Neighbor c = neighbor_motion(list, part.x + part.pred_width, part.y - 1, mb_x, mb_y, done, current);
  if (!c.available) c = neighbor_motion(list, part.x - 1, part.y - 1, mb_x, mb_y, done, current);

  // Substitute A when only A is there (8.4.1.3)
  if (!b.available && !c.available && a.available) {
    b = a;
    c = a;
  }

  // Directional predictors for 16x8 and 8x16
  if (shape == SHAPE_16X8_TOP && b.ref_idx == ref_idx) return b.mv;
  if (shape == SHAPE_16X8_BOTTOM && a.ref_idx == ref_idx) return a.mv;
  if (shape == SHAPE_8X16_LEFT && a.ref_idx == ref_idx) return a.mv;
  if (shape == SHAPE_8X16_RIGHT && c.ref_idx == ref_idx) return c.mv;

  // Median with the single-match rule (8.4.1.3.1)
  int matches = (a.ref_idx == ref_idx) + (b.ref_idx == ref_idx) + (c.ref_idx == ref_idx);
  if (matches == 1) {
    if (a.ref_idx == ref_idx) return a.mv;
    if (b.ref_idx == ref_idx) return b.mv;
    return c.mv;
  }
  Mv mv;
  mv.x = int16_t(median3(a.mv.x, b.mv.x, c.mv.x));
  mv.y = int16_t(median3(a.mv.y, b.mv.y, c.mv.y));
  return mv;
}

Mv Recon::skip_mv(int mb_x, int mb_y) const {
  std::array<bool, 16> done{};
  std::array<BlockMotion, 16> current{};
  Neighbor a = neighbor_motion(0, -1, 0, mb_x, mb_y, done, current);
  Neighbor b = neighbor_motion(0, 0, -1, mb_x, mb_y, done, current);
  Mv zero;
  if (!a.available || !b.available) return zero;
  if (a.ref_idx == 0 && a.mv.x == 0 && a.mv.y == 0) return zero;
  if (b.ref_idx == 0 && b.mv.x == 0 && b.mv.y == 0) return zero;
  Partition whole;
  return predict_mv(0, 0, whole, mb_x, mb_y, done, current, SHAPE_MEDIAN);
}

void Recon::inter_prediction(const MbRec& mb, MbState& state) {
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  std::array<bool, 16> done{};
  std::array<BlockMotion, 16> motion{};

  // Direct macroblocks predict every 4x4 block from the derived motion
  if (mb.mb_class == MB_B_SKIP || mb.mb_class == MB_B_DIRECT) {
    direct_motion(mb_x, mb_y, 0xF, motion, done);
    for (int raster = 0; raster < 16; raster++) {
      Partition block;
      block.x = (raster & 3) * 4;
      block.y = (raster >> 2) * 4;
      block.width = 4;
      block.height = 4;
      predict_partition(block, mb_x, mb_y, motion[raster]);
    }
    state.blocks = motion;
    return;
  }

  std::vector<Partition> parts = partitions(mb);
  int direct_done = 0;
  for (size_t index = 0; index < parts.size(); index++) {
    const Partition& part = parts[index];
    int shape = SHAPE_MEDIAN;
    if (mb.mb_class == MB_INTER && mb.part == PART_16X8) {
      shape = index == 0 ? SHAPE_16X8_TOP : SHAPE_16X8_BOTTOM;
    } else if (mb.mb_class == MB_INTER && mb.part == PART_8X16) {
      shape = index == 0 ? SHAPE_8X16_LEFT : SHAPE_8X16_RIGHT;
    }

    if (slices_.back().rec.slice_type == SLICE_P && part.pred != PRED_L0) {
      current_.errors.push_back("macroblock " + std::to_string(mb.mb_addr) +
                                " of a P slice predicts from other than list 0");
    }

    // Direct sub-macroblocks of B_8x8
    if (part.pred == PRED_DIRECT && mb.mb_class == MB_INTER && mb.part == PART_8X8) {
      if (direct_done & (1 << part.part8x8)) continue;
      direct_done |= 1 << part.part8x8;
      direct_motion(mb_x, mb_y, 1 << part.part8x8, motion, done);
      for (int k = 0; k < 4; k++) {
        int raster = ((part.part8x8 >> 1) * 2 + (k >> 1)) * 4 + (part.part8x8 & 1) * 2 + (k & 1);
        Partition block;
        block.x = (raster & 3) * 4;
        block.y = (raster >> 2) * 4;
        block.width = 4;
        block.height = 4;
        predict_partition(block, mb_x, mb_y, motion[raster]);
      }
      continue;
    }

    BlockMotion block;
    for (int list = 0; list < 2; list++) {
      if (!(part.pred & (1 << list))) continue;
      int ref_idx = mb.mb_class == MB_P_SKIP ? 0 : mb.ref_idx[list][part.part8x8];
      Mv mv;
      if (mb.mb_class == MB_P_SKIP) {
        mv = skip_mv(mb_x, mb_y);
      } else {
        mv = predict_mv(list, ref_idx, part, mb_x, mb_y, done, motion, shape);
        mv.x = int16_t(mv.x + mb.mvd[list][part.first_block].x);
        mv.y = int16_t(mv.y + mb.mvd[list][part.first_block].y);
      }
      block.ref_idx[list] = ref_idx;
      block.mv[list] = mv;
      resolve_reference(list, mb.mb_addr, block);
    }
    for (int y = part.y; y < part.y + part.height; y += 4) {
      for (int x = part.x; x < part.x + part.width; x += 4) {
        motion[(y / 4) * 4 + x / 4] = block;
        done[(y / 4) * 4 + x / 4] = true;
      }
    }
    predict_partition(part, mb_x, mb_y, block);
  }
  state.blocks = motion;
}

void Recon::resolve_reference(int list, int mb_addr, BlockMotion& block) {
  const RefEntry* entry = reference_entry(list, block.ref_idx[list]);
  if (entry != nullptr) {
    block.ref_pic[list] = entry->slot * 4 + entry->parity;
    block.ref_serial[list] = entry->serial;
  } else {
    block.ref_pic[list] = -1;
    current_.errors.push_back("macroblock " + std::to_string(mb_addr) + " names a missing reference");
  }
}

// Temporal concealment reads the conceal record's picture instead of a list entry
const RefEntry* Recon::reference_entry(int list, int ref_idx) const {
  if (concealing_) return (list == 0 && conceal_ref_.valid) ? &conceal_ref_ : nullptr;
  const SliceRec& slice_rec = slices_.back().rec;
  int count = list == 0 ? slice_rec.num_ref_l0 : slice_rec.num_ref_l1;
  if (mbaff_ && mb_field_) {
    if (ref_idx < 0 || ref_idx >= 2 * count || !slice_rec.list[list][ref_idx >> 1].valid) return nullptr;
    RefEntry& entry = field_entry_[list];
    entry = slice_rec.list[list][ref_idx >> 1];
    bool same = (ref_idx & 1) == 0;
    entry.parity = uint8_t((parity_ == FIELD_TOP) == same ? FIELD_TOP : FIELD_BOTTOM);
    return &entry;
  }
  if (ref_idx < 0 || ref_idx >= count || !slice_rec.list[list][ref_idx].valid) return nullptr;
  return &slice_rec.list[list][ref_idx];
}

// Spatial and temporal direct motion of the 8x8 quadrants in mask (8.4.1.2)
void Recon::direct_motion(int mb_x, int mb_y, int mask, std::array<BlockMotion, 16>& motion,
                          std::array<bool, 16>& done) {
  const SliceRec& slice_rec = slices_.back().rec;
  int mb_addr = mb_y * current_.pic.width_mbs + mb_x;
  // A frame picture over a field pair takes the field nearer in order (Table 8-6) and its
  // macroblock row mb_y / 2 (Table 8-8)
  bool col_frame = slot_motion(slice_rec.list[1][0].slot) != nullptr;
  if (mbaff_ || (field_ && col_frame) || (!field_ && !col_frame && slice_rec.list[1][0].valid)) {
    direct_motion_mbaff(mb_x, mb_y, mask, motion, done);
    return;
  }
  const RefEntry& col_entry = slice_rec.list[1][0];
  const std::vector<MbState>* col_motion = colocated_motion(col_entry);
  if (slice_rec.num_ref_l1 == 0 || !col_entry.valid || col_motion == nullptr ||
      col_motion->size() != current_.mbs.size()) {
    current_.errors.push_back("macroblock " + std::to_string(mb_addr) +
                              " has no co-located picture for direct prediction");
    return;
  }
  const MbState& col = (*col_motion)[mb_addr];

  // Co-located motion of one 4x4 block (8.4.1.2.1)
  auto col_block = [&](int raster, int& ref_idx, Mv& mv, int& serial, int& parity) {
    if (slice_rec.direct_8x8_inference) {
      int corner_x = (raster & 3) < 2 ? 0 : 3;
      int corner_y = (raster >> 2) < 2 ? 0 : 3;
      raster = corner_y * 4 + corner_x;
    }
    ref_idx = -1;
    mv = Mv();
    serial = -1;
    parity = FIELD_FRAME;
    if (col.intra) return;
    const BlockMotion& block = col.blocks[raster];
    int list = block.ref_idx[0] >= 0 ? 0 : 1;
    ref_idx = block.ref_idx[list];
    mv = block.mv[list];
    serial = block.ref_serial[list];
    parity = block.ref_pic[list] & 3;
  };

  // Spatial direct: references and predictors from the macroblock neighbors
  int spatial_ref[2] = {-1, -1};
  Mv spatial_mv[2];
  bool zero_prediction = false;
  if (slice_rec.direct_spatial) {
    std::array<bool, 16> outside{};
    std::array<BlockMotion, 16> none{};
    Partition whole;
    for (int list = 0; list < 2; list++) {
      Neighbor a = neighbor_motion(list, -1, 0, mb_x, mb_y, outside, none);
      Neighbor b = neighbor_motion(list, 0, -1, mb_x, mb_y, outside, none);
      Neighbor c = neighbor_motion(list, 16, -1, mb_x, mb_y, outside, none);
      if (!c.available) c = neighbor_motion(list, -1, -1, mb_x, mb_y, outside, none);
      auto min_positive = [](int x, int y) { return (x >= 0 && y >= 0) ? std::min(x, y) : std::max(x, y); };
      spatial_ref[list] = min_positive(a.ref_idx, min_positive(b.ref_idx, c.ref_idx));
    }
    if (spatial_ref[0] < 0 && spatial_ref[1] < 0) {
      spatial_ref[0] = 0;
      spatial_ref[1] = 0;
      zero_prediction = true;
    }
    for (int list = 0; list < 2; list++) {
      if (spatial_ref[list] >= 0 && !zero_prediction)
        spatial_mv[list] = predict_mv(list, spatial_ref[list], whole, mb_x, mb_y, outside, none, SHAPE_MEDIAN);
    }
  }

  for (int raster = 0; raster < 16; raster++) {
    int quadrant = ((raster >> 2) / 2) * 2 + (raster & 3) / 2;
    if (!(mask & (1 << quadrant))) continue;
    int col_ref = -1;
    int col_serial = -1;
    int col_parity = FIELD_FRAME;
    Mv col_mv;
    col_block(raster, col_ref, col_mv, col_serial, col_parity);
    BlockMotion block;
    if (slice_rec.direct_spatial) {
      bool col_zero = !col_entry.long_term && col_ref == 0 && col_mv.x >= -1 && col_mv.x <= 1 &&
                      col_mv.y >= -1 && col_mv.y <= 1;
      for (int list = 0; list < 2; list++) {
        if (spatial_ref[list] < 0) continue;
        block.ref_idx[list] = spatial_ref[list];
        bool zero = zero_prediction || (spatial_ref[list] == 0 && col_zero);
        block.mv[list] = zero ? Mv() : spatial_mv[list];
        resolve_reference(list, mb_addr, block);
      }
    } else {
      // Temporal direct: map the co-located reference into list 0 and scale
      int ref0 = 0;
      if (col_ref >= 0) {
        ref0 = -1;
        for (int i = 0; i < slice_rec.num_ref_l0 && ref0 < 0; i++)
          if (slice_rec.list[0][i].valid && int(slice_rec.list[0][i].serial) == col_serial &&
              (!field_ || slice_rec.list[0][i].parity == col_parity))
            ref0 = i;
        if (ref0 < 0) {
          current_.errors.push_back("macroblock " + std::to_string(mb_addr) +
                                    " co-located reference is not in list 0");
          ref0 = 0;
        }
      }
      const RefEntry& pic0 = slice_rec.list[0][ref0];
      int td = std::min(std::max(picture_order(col_entry) - picture_order(pic0), -128), 127);
      Mv mv0 = col_mv;
      Mv mv1;
      if (td != 0 && !pic0.long_term) {
        int tb = std::min(std::max(current_poc() - picture_order(pic0), -128), 127);
        int tx = (16384 + std::abs(td / 2)) / td;
        int scale = std::min(std::max((tb * tx + 32) >> 6, -1024), 1023);
        mv0.x = int16_t((scale * col_mv.x + 128) >> 8);
        mv0.y = int16_t((scale * col_mv.y + 128) >> 8);
        mv1.x = int16_t(mv0.x - col_mv.x);
        mv1.y = int16_t(mv0.y - col_mv.y);
      }
      block.ref_idx[0] = ref0;
      block.ref_idx[1] = 0;
      block.mv[0] = mv0;
      block.mv[1] = mv1;
      resolve_reference(0, mb_addr, block);
      resolve_reference(1, mb_addr, block);
    }
    motion[raster] = block;
    done[raster] = true;
  }
}

void Recon::predict_partition(const Partition& part, int mb_x, int mb_y,
                              const BlockMotion& motion) {
  const SliceRec& slice_rec = slices_.back().rec;
  bool chroma = current_.pic.chroma_format != 0;
  int luma_pred[2][256] = {};
  int chroma_pred[2][2][64] = {};
  bool used[2] = {false, false};

  // Interpolate each list from its slot picture
  for (int list = 0; list < 2; list++) {
    if (motion.ref_idx[list] < 0 || motion.ref_pic[list] < 0) continue;
    const RefEntry& entry = *reference_entry(list, motion.ref_idx[list]);
    const Frame* ref = reference_frame(entry);
    if (ref == nullptr || ref->width_mbs != current_.pic.width_mbs || ref->height_mbs != height_mbs_) {
      current_.errors.push_back("slot " + std::to_string(entry.slot) + " holds no usable picture");
      continue;
    }
    used[list] = true;
    Mv mv = motion.mv[list];
    int x0 = mb_x * 16 + part.x + (mv.x >> 2) - NTV_LUMA_WIN_OFFSET;
    int y0 = mb_y * 16 + part.y + (mv.y >> 2) - NTV_LUMA_WIN_OFFSET;
    int window[NTV_LUMA_WIN * NTV_LUMA_WIN];
    for (int y = 0; y < NTV_LUMA_WIN; y++)
      for (int x = 0; x < NTV_LUMA_WIN; x++)
        window[y * NTV_LUMA_WIN + x] = ref->luma.clamped(x0 + x, y0 + y);
    ntv_luma_interp(window, part.width, part.height, mv.x & 3, mv.y & 3, luma_pred[list]);
    if (!chroma) continue;
    // A field of the other parity sits a quarter chroma line away (Table 8-10)
    int chroma_y = mv.y;
    if (field_ && entry.parity != FIELD_FRAME && entry.parity != parity_)
      chroma_y += parity_ == FIELD_TOP ? -2 : 2;
    int cx0 = mb_x * 8 + part.x / 2 + (mv.x >> 3);
    int cy0 = mb_y * 8 + part.y / 2 + (chroma_y >> 3);
    for (int component = 0; component < 2; component++) {
      const Plane& plane = component == 0 ? ref->cb : ref->cr;
      int chroma_window[NTV_CHROMA_WIN * NTV_CHROMA_WIN];
      for (int y = 0; y < NTV_CHROMA_WIN; y++)
        for (int x = 0; x < NTV_CHROMA_WIN; x++)
          chroma_window[y * NTV_CHROMA_WIN + x] = plane.clamped(cx0 + x, cy0 + y);
      ntv_chroma_interp(chroma_window, part.width / 2, part.height / 2, mv.x & 7, chroma_y & 7,
                        chroma_pred[component][list]);
    }
  }
  if (!used[0] && !used[1]) return;

  // Weight and combine (8.4.2.3)
  bool explicit_weights = !concealing_ &&
                          ((slice_rec.slice_type == SLICE_P && slice_rec.weighted_pred) ||
                           (slice_rec.slice_type == SLICE_B && slice_rec.weighted_bipred_idc == 1));
  bool implicit_weights =
      !concealing_ && slice_rec.slice_type == SLICE_B && slice_rec.weighted_bipred_idc == 2;
  auto combine = [&](int plane_index, int n, int* out) {
    const int* pred0 = plane_index == 0 ? luma_pred[0] : chroma_pred[plane_index - 1][0];
    const int* pred1 = plane_index == 0 ? luma_pred[1] : chroma_pred[plane_index - 1][1];
    int log_wd = plane_index == 0 ? slice_rec.luma_log2_denom : slice_rec.chroma_log2_denom;
    int weight[2] = {1 << log_wd, 1 << log_wd};
    int offset[2] = {0, 0};
    if (explicit_weights) {
      for (int list = 0; list < 2; list++) {
        if (!used[list]) continue;
        const WeightEntry& entry = slice_rec.weight[list][motion.ref_idx[list] >> (mbaff_ && mb_field_ ? 1 : 0)];
        if (plane_index == 0 && entry.luma_flag) {
          weight[list] = entry.luma_weight;
          offset[list] = entry.luma_offset;
        } else if (plane_index > 0 && entry.chroma_flag) {
          weight[list] = plane_index == 1 ? entry.cb_weight : entry.cr_weight;
          offset[list] = plane_index == 1 ? entry.cb_offset : entry.cr_offset;
        }
      }
    }
    if (used[0] && used[1]) {
      if (implicit_weights) {
        RefEntry ref0 = *reference_entry(0, motion.ref_idx[0]);
        RefEntry ref1 = *reference_entry(1, motion.ref_idx[1]);
        int poc0 = picture_order(ref0);
        int poc1 = picture_order(ref1);
        int weight0 = 32;
        int weight1 = 32;
        int td = std::min(std::max(poc1 - poc0, -128), 127);
        if (td != 0 && !ref0.long_term && !ref1.long_term) {
          int tb = std::min(std::max(current_poc() - poc0, -128), 127);
          int tx = (16384 + std::abs(td / 2)) / td;
          int scale = std::min(std::max((tb * tx + 32) >> 6, -1024), 1023);
          if ((scale >> 2) >= -64 && (scale >> 2) <= 128) {
            weight0 = 64 - (scale >> 2);
            weight1 = scale >> 2;
          }
        }
        ntv_weight_bi(pred0, pred1, n, 5, weight0, weight1, 0, 0, out);
      } else if (explicit_weights) {
        ntv_weight_bi(pred0, pred1, n, log_wd, weight[0], weight[1], offset[0], offset[1], out);
      } else {
        ntv_weight_default(pred0, pred1, n, out);
      }
      return;
    }
    int list = used[0] ? 0 : 1;
    const int* pred = list == 0 ? pred0 : pred1;
    if (explicit_weights) {
      ntv_weight_uni(pred, n, log_wd, weight[list], offset[list], out);
    } else {
      for (int i = 0; i < n; i++) out[i] = pred[i];
    }
  };

  int out[256];
  Plane& luma = current_.before_deblock.luma;
  combine(0, 256, out);
  for (int y = 0; y < part.height; y++)
    for (int x = 0; x < part.width; x++)
      luma.at(mb_x * 16 + part.x + x, mb_y * 16 + part.y + y) = uint8_t(out[y * 16 + x]);
  if (!chroma) return;
  for (int component = 0; component < 2; component++) {
    Plane& plane = component == 0 ? current_.before_deblock.cb : current_.before_deblock.cr;
    combine(component + 1, 64, out);
    for (int y = 0; y < part.height / 2; y++)
      for (int x = 0; x < part.width / 2; x++)
        plane.at(mb_x * 8 + part.x / 2 + x, mb_y * 8 + part.y / 2 + y) = uint8_t(out[y * 8 + x]);
  }
}

// Concealment runs go through the normal paths as P_Skip or intra DC macroblocks of the
// latest slice, with the QP of the macroblock before them

void Recon::conceal(const ConcealRec& run) {
  if (!in_picture_) {
    current_.errors.push_back("conceal record outside a picture");
    return;
  }

  // A picture whose first slice was lost gets default slice parameters
  if (slices_.empty()) {
    SliceState state;
    state.index = 0;
    state.rec.slice_type = SLICE_P;
    slices_.push_back(state);
  }
  bool temporal = run.mode == CONCEAL_TEMPORAL && run.ref_pic.valid;
  concealing_ = temporal;
  conceal_ref_ = run.ref_pic;
  for (unsigned i = 0; i < run.count; i++) {
    MbRec mb;
    mb.mb_addr = uint16_t(run.first_mb + i);
    if (mb.mb_addr >= current_.mbs.size()) {
      current_.errors.push_back("conceal run past the end of the picture");
      break;
    }
    if (temporal) {
      mb.mb_class = MB_P_SKIP;
    } else {
      mb.mb_class = MB_I16X16;
      mb.intra16_mode = 2;
      mb.intra_chroma_mode = 0;
    }
    mb.qp = uint8_t(last_qp_);
    reconstruct(mb, EMAP_CONCEALED);
  }
  concealing_ = false;
}

void Recon::end(const EndRec& end_rec) {
  if (!in_picture_) {
    current_.errors.push_back("end record outside a picture");
    return;
  }
  current_.end = end_rec;
  current_.aborted = end_rec.abort;
  if (!end_rec.abort && !field_) {
    deblock();
    slot_frames_[current_.pic.slot] = current_.after_deblock;
    slot_motion_[current_.pic.slot] = current_.mbs;
    slot_emaps_[current_.pic.slot] = current_.emap;
  } else if (!end_rec.abort) {
    deblock();

    // Interleave the field into its frame; a first field fills both parities until its pair
    Frame& frame = slot_frames_[current_.pic.slot];
    bool fresh = !current_.pic.second_field || frame.width_mbs != current_.pic.width_mbs ||
                 frame.height_mbs != current_.pic.height_mbs;
    if (fresh) frame.resize(current_.pic.width_mbs, current_.pic.height_mbs);
    const Frame& field = current_.after_deblock;
    int bottom = parity_ == FIELD_BOTTOM ? 1 : 0;
    for (int plane = 0; plane < 3; plane++) {
      const Plane& source = plane == 0 ? field.luma : (plane == 1 ? field.cb : field.cr);
      Plane& target = plane == 0 ? frame.luma : (plane == 1 ? frame.cb : frame.cr);
      for (int y = 0; y < source.height; y++) {
        for (int x = 0; x < source.width; x++) {
          target.at(x, 2 * y + bottom) = source.at(x, y);
          if (fresh) target.at(x, 2 * y + 1 - bottom) = source.at(x, y);
        }
      }
    }
    field_motion_[current_.pic.slot * 4 + parity_] = current_.mbs;

    // Field macroblock row y fills error map row 2y + parity of the frame
    std::vector<uint8_t>& map = slot_emaps_[current_.pic.slot];
    std::size_t width = std::size_t(current_.pic.width_mbs);
    if (fresh || map.size() != width * current_.pic.height_mbs) map.assign(width * current_.pic.height_mbs, EMAP_DECODED);
    for (std::size_t index = 0; index < current_.emap.size(); index++) {
      std::size_t row = 2 * (index / width) + std::size_t(bottom);
      map[row * width + index % width] = current_.emap[index];
      if (fresh) map[(row + 1 - 2 * std::size_t(bottom)) * width + index % width] = current_.emap[index];
    }
    slot_motion_.erase(current_.pic.slot);
  }
  in_picture_ = false;
  if (on_picture) on_picture(current_);
}

// A field of a slot picture as a half-height frame, built once per picture
const Frame* Recon::reference_frame(const RefEntry& entry) {
  const Frame* frame = slot_frame(entry.slot);
  if (frame == nullptr || entry.parity == FIELD_FRAME) return frame;
  int key = entry.slot * 4 + entry.parity;
  auto found = field_views_.find(key);
  if (found != field_views_.end()) return &found->second;
  Frame& view = field_views_[key];
  view.resize(frame->width_mbs, frame->height_mbs / 2);
  int bottom = entry.parity == FIELD_BOTTOM ? 1 : 0;
  for (int plane = 0; plane < 3; plane++) {
    const Plane& source = plane == 0 ? frame->luma : (plane == 1 ? frame->cb : frame->cr);
    Plane& target = plane == 0 ? view.luma : (plane == 1 ? view.cb : view.cr);
    for (int y = 0; y < target.height; y++)
      for (int x = 0; x < target.width; x++) target.at(x, y) = source.at(x, 2 * y + bottom);
  }
  return &view;
}

// Co-located motion of the same structure; other structures go through direct_motion_mbaff
const std::vector<MbState>* Recon::colocated_motion(const RefEntry& entry) const {
  if (!field_) return slot_motion(entry.slot);
  auto found = field_motion_.find(entry.slot * 4 + entry.parity);
  return found == field_motion_.end() ? nullptr : &found->second;
}

int Recon::current_poc() const {
  if (parity_ == FIELD_TOP) return current_.pic.poc_top;
  if (parity_ == FIELD_BOTTOM) return current_.pic.poc_bottom;
  return std::min(current_.pic.poc_top, current_.pic.poc_bottom);
}

const std::vector<uint8_t>* Recon::slot_emap(int slot) const {
  auto found = slot_emaps_.find(slot);
  return found == slot_emaps_.end() ? nullptr : &found->second;
}

const Frame* Recon::slot_frame(int slot) const {
  auto found = slot_frames_.find(slot);
  return found == slot_frames_.end() ? nullptr : &found->second;
}

const std::vector<MbState>* Recon::slot_motion(int slot) const {
  auto found = slot_motion_.find(slot);
  return found == slot_motion_.end() ? nullptr : &found->second;
}

// Deblocking of frame and field pictures (8.7)

void Recon::deblock() {
  current_.after_deblock = current_.before_deblock;
  if (mbaff_) {
    bool saved_field = field_;
    int pairs = current_.pic.width_mbs * current_.pic.height_mbs / 2;
    for (int pair = 0; pair < pairs; pair++)
      for (int bottom = 0; bottom < 2; bottom++) deblock_mbaff_mb(pair, bottom);
    field_ = saved_field;
    return;
  }
  for (int mb_y = 0; mb_y < height_mbs_; mb_y++)
    for (int mb_x = 0; mb_x < current_.pic.width_mbs; mb_x++) deblock_mb(mb_x, mb_y);
}

int Recon::boundary_strength(const MbState& p, int p_block, const MbState& q, int q_block,
                             bool mb_edge, bool vertical) const {
  // Field macroblocks take bS 4 only on vertical edges and compare vertical vectors in field units
  if (p.intra || q.intra) return (mb_edge && (vertical || !field_)) ? 4 : 3;
  int limit_y = field_ ? 2 : 4;
  auto mv_differs = [limit_y](const Mv& a, const Mv& b) {
    return std::abs(a.x - b.x) >= 4 || std::abs(a.y - b.y) >= limit_y;
  };
  if (((p.nonzero >> p_block) & 1) || ((q.nonzero >> q_block) & 1)) return 2;
  const BlockMotion& a = p.blocks[p_block];
  const BlockMotion& b = q.blocks[q_block];
  int count_a = (a.ref_idx[0] >= 0) + (a.ref_idx[1] >= 0);
  int count_b = (b.ref_idx[0] >= 0) + (b.ref_idx[1] >= 0);
  if (count_a != count_b) return 1;
  if (count_a == 1) {
    int list_a = a.ref_idx[0] >= 0 ? 0 : 1;
    int list_b = b.ref_idx[0] >= 0 ? 0 : 1;
    if (a.ref_pic[list_a] != b.ref_pic[list_b]) return 1;
    return mv_differs(a.mv[list_a], b.mv[list_b]) ? 1 : 0;
  }
  if (count_a == 2) {
    bool same_set = (a.ref_pic[0] == b.ref_pic[0] && a.ref_pic[1] == b.ref_pic[1]) ||
                    (a.ref_pic[0] == b.ref_pic[1] && a.ref_pic[1] == b.ref_pic[0]);
    if (!same_set) return 1;
    bool straight = mv_differs(a.mv[0], b.mv[0]) || mv_differs(a.mv[1], b.mv[1]);
    bool crossed = mv_differs(a.mv[0], b.mv[1]) || mv_differs(a.mv[1], b.mv[0]);
    if (a.ref_pic[0] != a.ref_pic[1]) {
      return (a.ref_pic[0] == b.ref_pic[0] ? straight : crossed) ? 1 : 0;
    }
    return (straight && crossed) ? 1 : 0;
  }
  return 0;
}

void Recon::deblock_mb(int mb_x, int mb_y) {
  int width = current_.pic.width_mbs;
  const MbState& q = current_.mbs[mb_y * width + mb_x];
  if (!q.decoded || q.slice < 0 || q.slice >= int(slices_.size())) return;
  const SliceRec& slice_rec = slices_[q.slice].rec;
  if (slice_rec.disable_deblocking == 1) return;
  auto edge_allowed = [&](int nx, int ny) {
    if (nx < 0 || ny < 0) return false;
    const MbState& p = current_.mbs[ny * width + nx];
    if (!p.decoded) return false;

    // Skip an edge between a decoded and a concealed macroblock, so concealment never spreads
    if ((p.emap == EMAP_CONCEALED) != (q.emap == EMAP_CONCEALED)) return false;
    return slice_rec.disable_deblocking != 2 || p.slice == q.slice;
  };
  bool left_edge = edge_allowed(mb_x - 1, mb_y);
  bool top_edge = edge_allowed(mb_x, mb_y - 1);
  int offset_a = slice_rec.alpha_offset_div2 * 2;
  int offset_b = slice_rec.beta_offset_div2 * 2;
  bool chroma = current_.pic.chroma_format != 0;
  Frame& frame = current_.after_deblock;

  for (int direction = 0; direction < 2; direction++) {
    bool vertical = direction == 0;
    const MbState* neighbor = nullptr;
    if (vertical && left_edge) neighbor = &current_.mbs[mb_y * width + mb_x - 1];
    if (!vertical && top_edge) neighbor = &current_.mbs[(mb_y - 1) * width + mb_x];
    int strength[4][4] = {};

    // Luma edges
    for (int edge = 0; edge < 4; edge++) {
      if (edge == 0 && neighbor == nullptr) continue;
      if (edge > 0 && q.transform_8x8 && (edge & 1)) continue;
      const MbState& p = edge == 0 ? *neighbor : q;
      int bs[16];
      for (int k = 0; k < 4; k++) {
        int q_block = vertical ? k * 4 + edge : edge * 4 + k;
        int p_block;
        if (vertical) {
          p_block = edge == 0 ? k * 4 + 3 : k * 4 + edge - 1;
        } else {
          p_block = edge == 0 ? 12 + k : (edge - 1) * 4 + k;
        }
        strength[edge][k] = boundary_strength(p, p_block, q, q_block, edge == 0, vertical);
        for (int line = 0; line < 4; line++) bs[k * 4 + line] = strength[edge][k];
      }
      int samples[128];
      for (int line = 0; line < 16; line++) {
        for (int i = 0; i < 8; i++) {
          int x = mb_x * 16 + (vertical ? edge * 4 - 4 + i : line);
          int y = mb_y * 16 + (vertical ? line : edge * 4 - 4 + i);
          samples[line * 8 + i] = frame.luma.at(x, y);
        }
      }
      ntv_deblock_edge(0, bs, 16, p.qp, q.qp, offset_a, offset_b, samples);
      for (int line = 0; line < 16; line++) {
        for (int i = 0; i < 8; i++) {
          int x = mb_x * 16 + (vertical ? edge * 4 - 4 + i : line);
          int y = mb_y * 16 + (vertical ? line : edge * 4 - 4 + i);
          frame.luma.at(x, y) = uint8_t(samples[line * 8 + i]);
        }
      }
    }
    if (!chroma) continue;

    // Chroma edges 0 and 4 take bS from luma edges 0 and 2
    for (int component = 0; component < 2; component++) {
      Plane& plane = component == 0 ? frame.cb : frame.cr;
      int offset = component == 0 ? slice_rec.chroma_qp_offset : slice_rec.second_chroma_qp_offset;
      for (int edge = 0; edge < 2; edge++) {
        if (edge == 0 && neighbor == nullptr) continue;
        const MbState& p = edge == 0 ? *neighbor : q;
        int bs[16];
        for (int line = 0; line < 8; line++) bs[line] = strength[edge * 2][line / 2];
        int samples[128];
        for (int line = 0; line < 8; line++) {
          for (int i = 0; i < 8; i++) {
            int x = mb_x * 8 + (vertical ? edge * 4 - 4 + i : line);
            int y = mb_y * 8 + (vertical ? line : edge * 4 - 4 + i);
            bool inside = i >= 2 && i < 6;
            samples[line * 8 + i] = inside ? plane.at(x, y) : 0;
          }
        }
        ntv_deblock_edge(1, bs, 8, ntv_chroma_qp(p.qp, offset), ntv_chroma_qp(q.qp, offset),
                         offset_a, offset_b, samples);
        for (int line = 0; line < 8; line++) {
          for (int i = 2; i < 6; i++) {
            int x = mb_x * 8 + (vertical ? edge * 4 - 4 + i : line);
            int y = mb_y * 8 + (vertical ? line : edge * 4 - 4 + i);
            plane.at(x, y) = uint8_t(samples[line * 8 + i]);
          }
        }
      }
    }
  }
}

// Deblocking of one macroblock of an MBAFF frame. A field macroblock filters the rows of its
// parity, and every edge takes its p samples at their geometric places above or to the left, so
// an edge between pairs of different kinds finds a different p macroblock on alternate lines.
void Recon::deblock_mbaff_mb(int pair, int bottom) {
  int width = current_.pic.width_mbs;
  int pair_x = pair % width;
  int pair_y = pair / width;
  auto raster = [&](int p, int b) { return ((p / width) * 2 + b) * width + p % width; };
  const MbState& q = current_.mbs[raster(pair, bottom)];
  if (!q.decoded || q.slice < 0 || q.slice >= int(slices_.size())) return;
  const SliceRec& slice_rec = slices_[q.slice].rec;
  if (slice_rec.disable_deblocking == 1) return;

  // Both macroblocks take the kind of the pair's top macroblock, a concealed top being a frame one
  const bool q_field = current_.mbs[raster(pair, 0)].field;
  field_ = q_field;
  auto usable = [&](int p) {
    if (p < 0) return false;
    const MbState& top = current_.mbs[raster(p, 0)];
    return top.decoded && (slice_rec.disable_deblocking != 2 || top.slice == q.slice);
  };

  // Skip an edge between a decoded and a concealed macroblock, line by line on mixed edges
  auto concealed_apart = [&](const MbState& p) {
    return (p.emap == EMAP_CONCEALED) != (q.emap == EMAP_CONCEALED);
  };
  int offset_a = slice_rec.alpha_offset_div2 * 2;
  int offset_b = slice_rec.beta_offset_div2 * 2;
  bool chroma = current_.pic.chroma_format != 0;
  Frame& frame = current_.after_deblock;
  int step = q_field ? 2 : 1;
  int luma_row0 = q_field ? pair_y * 32 + bottom : (pair_y * 2 + bottom) * 16;
  int chroma_row0 = q_field ? pair_y * 16 + bottom : (pair_y * 2 + bottom) * 8;
  int luma_col0 = pair_x * 16;
  int chroma_col0 = pair_x * 8;
  auto mixed_strength = [](const MbState& p, int p_block, const MbState& q_state, int q_block, bool vertical) {
    if (p.intra || q_state.intra) return vertical ? 4 : 3;
    if (((p.nonzero >> p_block) & 1) || ((q_state.nonzero >> q_block) & 1)) return 2;
    return 1;
  };

  // Filter one line across an edge; vertical edges run along rows, horizontal ones along columns
  auto filter_line = [&](Plane& plane, bool is_chroma, bool vertical, int x, int y, int y_step, int bs, int qp_p,
                         int qp_q) {
    if (bs == 0) return;
    int samples[8];
    for (int i = 0; i < 8; i++) {
      int sx = vertical ? x - 4 + i : x;
      int sy = vertical ? y : y + (i - 4) * y_step;
      bool inside = !is_chroma || (i >= 2 && i < 6);
      samples[i] = inside ? plane.at(sx, sy) : 0;
    }
    int line_bs[16] = {bs};
    ntv_deblock_edge(is_chroma ? 1 : 0, line_bs, 1, qp_p, qp_q, offset_a, offset_b, samples);
    for (int i = 0; i < 8; i++) {
      if (is_chroma && (i < 2 || i >= 6)) continue;
      int sx = vertical ? x - 4 + i : x;
      int sy = vertical ? y : y + (i - 4) * y_step;
      plane.at(sx, sy) = uint8_t(samples[i]);
    }
  };
  auto chroma_qp = [&](int component, int qp) {
    return ntv_chroma_qp(qp, component == 0 ? slice_rec.chroma_qp_offset : slice_rec.second_chroma_qp_offset);
  };

  // Left macroblock edge, one p macroblock per line
  int pair_a = pair_x > 0 ? pair - 1 : -1;
  if (usable(pair_a)) {
    bool a_field = current_.mbs[raster(pair_a, 0)].field;
    bool mixed = a_field != q_field;
    const MbState* p_line[16];
    int bs_line[16];
    for (int line = 0; line < 16; line++) {
      int row = luma_row0 + step * line - pair_y * 32;
      int p_bottom = a_field ? (row & 1) : (row >= 16 ? 1 : 0);
      int p_row = a_field ? row >> 1 : row % 16;
      p_line[line] = &current_.mbs[raster(pair_a, p_bottom)];
      int p_block = (p_row / 4) * 4 + 3;
      int q_block = (line / 4) * 4;
      bs_line[line] = mixed ? mixed_strength(*p_line[line], p_block, q, q_block, true)
                            : boundary_strength(*p_line[line], p_block, q, q_block, true, true);
      if (concealed_apart(*p_line[line])) bs_line[line] = 0;
      filter_line(frame.luma, false, true, luma_col0, luma_row0 + step * line, 1, bs_line[line], p_line[line]->qp,
                  q.qp);
    }
    if (chroma) {
      for (int component = 0; component < 2; component++) {
        Plane& plane = component == 0 ? frame.cb : frame.cr;
        for (int line = 0; line < 8; line++) {
          int luma_line = mixed && !q_field ? 4 * (line >> 1) + (line & 1) : 2 * line;
          filter_line(plane, true, true, chroma_col0, chroma_row0 + step * line, 1, bs_line[luma_line],
                      chroma_qp(component, p_line[luma_line]->qp), chroma_qp(component, q.qp));
        }
      }
    }
  }

  // Inner vertical edges
  int strength[4][4] = {};
  for (int edge = 1; edge < 4; edge++) {
    if (q.transform_8x8 && (edge & 1)) continue;
    for (int k = 0; k < 4; k++) strength[edge][k] = boundary_strength(q, k * 4 + edge - 1, q, k * 4 + edge, false, true);
    for (int line = 0; line < 16; line++)
      filter_line(frame.luma, false, true, luma_col0 + 4 * edge, luma_row0 + step * line, 1, strength[edge][line / 4],
                  q.qp, q.qp);
    if (!chroma || edge != 2) continue;
    for (int component = 0; component < 2; component++) {
      Plane& plane = component == 0 ? frame.cb : frame.cr;
      for (int line = 0; line < 8; line++)
        filter_line(plane, true, true, chroma_col0 + 4, chroma_row0 + step * line, 1, strength[2][line / 2],
                    chroma_qp(component, q.qp), chroma_qp(component, q.qp));
    }
  }

  // Top macroblock edge
  int pair_b = pair_y > 0 ? pair - width : -1;
  bool b_field = usable(pair_b) && current_.mbs[raster(pair_b, 0)].field;
  if (!q_field && bottom == 0 && usable(pair_b) && b_field) {
    // A frame macroblock under a field pair filters its top edge once per field
    for (int parity = 0; parity < 2; parity++) {
      const MbState& p = current_.mbs[raster(pair_b, parity)];
      if (concealed_apart(p)) continue;
      int bs[4];
      for (int k = 0; k < 4; k++) bs[k] = mixed_strength(p, 12 + k, q, k, false);
      for (int column = 0; column < 16; column++)
        filter_line(frame.luma, false, false, luma_col0 + column, luma_row0 + parity, 2, bs[column / 4], p.qp, q.qp);
      if (!chroma) continue;
      for (int component = 0; component < 2; component++) {
        Plane& plane = component == 0 ? frame.cb : frame.cr;
        for (int column = 0; column < 8; column++)
          filter_line(plane, true, false, chroma_col0 + column, chroma_row0 + parity, 2, bs[column / 2],
                      chroma_qp(component, p.qp), chroma_qp(component, q.qp));
      }
    }
  } else {
    const MbState* p = nullptr;
    bool mixed = false;
    if (!q_field && bottom == 1) {
      p = &current_.mbs[raster(pair, 0)];
    } else if (usable(pair_b)) {
      p = &current_.mbs[raster(pair_b, q_field && bottom == 0 && b_field ? 0 : 1)];
      mixed = b_field != q_field;
    }
    if (p != nullptr && concealed_apart(*p)) p = nullptr;
    if (p != nullptr) {
      int bs[4];
      for (int k = 0; k < 4; k++)
        bs[k] = mixed ? mixed_strength(*p, 12 + k, q, k, false) : boundary_strength(*p, 12 + k, q, k, true, false);
      for (int column = 0; column < 16; column++)
        filter_line(frame.luma, false, false, luma_col0 + column, luma_row0, step, bs[column / 4], p->qp, q.qp);
      if (chroma) {
        for (int component = 0; component < 2; component++) {
          Plane& plane = component == 0 ? frame.cb : frame.cr;
          for (int column = 0; column < 8; column++)
            filter_line(plane, true, false, chroma_col0 + column, chroma_row0, step, bs[column / 2],
                        chroma_qp(component, p->qp), chroma_qp(component, q.qp));
        }
      }
    }
  }

  // Inner horizontal edges
  for (int edge = 1; edge < 4; edge++) {
    if (q.transform_8x8 && (edge & 1)) continue;
    int bs[4];
    for (int k = 0; k < 4; k++) bs[k] = boundary_strength(q, (edge - 1) * 4 + k, q, edge * 4 + k, false, false);
    for (int column = 0; column < 16; column++)
      filter_line(frame.luma, false, false, luma_col0 + column, luma_row0 + step * 4 * edge, step, bs[column / 4],
                  q.qp, q.qp);
    if (!chroma || edge != 2) continue;
    for (int component = 0; component < 2; component++) {
      Plane& plane = component == 0 ? frame.cb : frame.cr;
      for (int column = 0; column < 8; column++)
        filter_line(plane, true, false, chroma_col0 + column, chroma_row0 + step * 4, step, bs[column / 2],
                    chroma_qp(component, q.qp), chroma_qp(component, q.qp));
    }
  }
}

void feed_ring(Recon& recon, const std::vector<uint8_t>& bytes) {
  for (const Record& rec : split_records(bytes)) recon.record(rec);
}

}  // namespace ntv
