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
  if (pic.mbaff) current_.errors.push_back("MBAFF pictures are not modeled yet");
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
  int width = current_.pic.width_mbs;
  int mb_x = mb.mb_addr % width;
  int mb_y = mb.mb_addr / width;
  MbState& state = current_.mbs[mb.mb_addr];
  state = MbState();
  state.slice = slices_.empty() ? -1 : slices_.back().index;
  state.mb_class = mb.mb_class;
  state.transform_8x8 = mb.mb_class == MB_I8X8 || (mb.mb_class >= MB_INTER && mb.transform_8x8);
  state.emap = uint8_t(emap);
  state.intra = mb.mb_class <= MB_IPCM;
  state.pcm = mb.mb_class == MB_IPCM;
  state.qp = state.pcm ? 0 : mb.qp;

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
  current_.emap[mb.mb_addr] = uint8_t(emap);
  last_qp_ = state.qp;
}

void Recon::add_block(Plane& plane, int x0, int y0, int size, const int* pred,
                      const int* residual) {
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      plane.at(x0 + x, y0 + y) = uint8_t(clip_pixel(pred[y * size + x] + residual[y * size + x]));
}

bool Recon::mb_available(int mb_x, int mb_y, bool for_intra) const {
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
  if (x < 0 && y < 16) return mb_available(mb_x - 1, mb_y, true);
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
  auto sample = [&](int x, int y) { return int(luma.at(base_x + x, base_y + y)); };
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
  int avail = (left ? NTV_AVAIL_LEFT : 0) | (top ? NTV_AVAIL_TOP : 0) |
              (top_left ? NTV_AVAIL_TOP_LEFT : 0);
  for (int component = 0; component < 2; component++) {
    Plane& plane = component == 0 ? current_.before_deblock.cb : current_.before_deblock.cr;
    int base_x = mb_x * 8;
    int base_y = mb_y * 8;
    int top_row[8];
    int left_column[8];
    for (int i = 0; i < 8; i++) {
      top_row[i] = top ? plane.at(base_x + i, base_y - 1) : 0;
      left_column[i] = left ? plane.at(base_x - 1, base_y + i) : 0;
    }
    int corner = top_left ? plane.at(base_x - 1, base_y - 1) : 0;
    int pred[64];
    ntv_intra_chroma(mb.intra_chroma_mode, top_row, left_column, corner, avail, pred);
    for (int i = 0; i < 64; i++) plane.at(base_x + i % 8, base_y + i / 8) = uint8_t(pred[i]);
  }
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
  if (current_.mbs[mb.mb_addr].transform_8x8) {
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
  if (ref_idx < 0 || ref_idx >= count || !slice_rec.list[list][ref_idx].valid) return nullptr;
  return &slice_rec.list[list][ref_idx];
}

// Spatial and temporal direct motion of the 8x8 quadrants in mask (8.4.1.2)
void Recon::direct_motion(int mb_x, int mb_y, int mask, std::array<BlockMotion, 16>& motion,
                          std::array<bool, 16>& done) {
  const SliceRec& slice_rec = slices_.back().rec;
  int mb_addr = mb_y * current_.pic.width_mbs + mb_x;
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
        const WeightEntry& entry = slice_rec.weight[list][motion.ref_idx[list]];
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
        const RefEntry& ref0 = slice_rec.list[0][motion.ref_idx[0]];
        const RefEntry& ref1 = slice_rec.list[1][motion.ref_idx[1]];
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

// Co-located motion of the same structure only; a frame used as a field or the reverse is
// reported by the caller as missing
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

void feed_ring(Recon& recon, const std::vector<uint8_t>& bytes) {
  for (const Record& rec : split_records(bytes)) recon.record(rec);
}

}  // namespace ntv
