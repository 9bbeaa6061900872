// Windows and expected prediction for the ntv_inter testbench
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <random>
#include <vector>

#include "ntv_recon_dpi.h"
#include "svdpi.h"

namespace {

struct Window {
  int chroma, list, block, width4, height4, mvx, mvy, pred_flags, ref_idx[2];
  int rows, cols;
  uint8_t s[24][24];
};

std::mt19937 rng;
std::vector<Window> windows;
int expect[24][16];

// Slice parameters by slice slot: weighting mode, denominators, weights and list entries
struct WeightEntry {
  int luma_weight, luma_offset, cb_weight, cb_offset, cr_weight, cr_offset, luma_flag, chroma_flag;
};
struct RefEntry {
  int poc_top, poc_bottom, parity, long_term;
};
enum Mode { MODE_DEFAULT, MODE_EXPLICIT, MODE_IMPLICIT };
struct Slice {
  int slice_type, weighted_pred, bipred_idc, luma_denom, chroma_denom, refs;
  WeightEntry weight[2][32];
  RefEntry ref[2][32];
};
Slice slices[8];
int pic_structure, pic_poc_top, pic_poc_bottom, pic_mbaff;
int cur_slot, cur_conceal, cur_field, cur_bottom;
int counts[4];  // windows of default, explicit and implicit macroblocks, and fallbacks

int range(int lo, int hi) { return lo + int(rng() % unsigned(hi - lo + 1)); }
int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

int order_of(int parity, int top, int bottom) {
  if (parity == 1) return top;
  if (parity == 2) return bottom;
  return std::min(top, bottom);
}

Mode mode_of(const Slice& sl) {
  if (sl.slice_type == 0 && sl.weighted_pred) return MODE_EXPLICIT;
  if (sl.slice_type == 1 && sl.bipred_idc == 1) return MODE_EXPLICIT;
  if (sl.slice_type == 1 && sl.bipred_idc == 2) return MODE_IMPLICIT;
  return MODE_DEFAULT;
}

// List entry of a reference index: a field macroblock of an MBAFF frame names entry refIdx / 2
int entry_of(int ref_idx) { return cur_field ? ref_idx >> 1 : ref_idx; }

// POC of the picture a reference index names: for a field macroblock the field of entry
// refIdx / 2 with the macroblock's parity for even refIdx and the other for odd (8.4.2.1)
int ref_order(const RefEntry& r, int ref_idx) {
  if (!cur_field) return order_of(r.parity, r.poc_top, r.poc_bottom);
  return (cur_bottom ^ (ref_idx & 1)) ? r.poc_bottom : r.poc_top;
}

// Implicit weights of a reference pair (H.264 8.4.2.3.1 with DistScaleFactor of 8.4.1.2.3)
void implicit_weights(const Slice& sl, int ref0, int ref1, int* w0, int* w1) {
  const RefEntry& a = sl.ref[0][entry_of(ref0)];
  const RefEntry& b = sl.ref[1][entry_of(ref1)];
  int cur = cur_field ? (cur_bottom ? pic_poc_bottom : pic_poc_top)
                      : order_of(pic_structure, pic_poc_top, pic_poc_bottom);
  int poc0 = ref_order(a, ref0);
  int poc1 = ref_order(b, ref1);
  int tb = clip3(-128, 127, cur - poc0);
  int td = clip3(-128, 127, poc1 - poc0);
  *w0 = 32;
  *w1 = 32;
  if (td == 0 || a.long_term || b.long_term) {
    counts[3]++;
    return;
  }
  int tx = (16384 + std::abs(td / 2)) / td;
  int scale = clip3(-1024, 1023, (tb * tx + 32) >> 6);
  if ((scale >> 2) < -64 || (scale >> 2) > 128) {
    counts[3]++;
    return;
  }
  *w0 = 64 - (scale >> 2);
  *w1 = scale >> 2;
}

int blk_x(int b) { return ((b >> 2) & 1) * 8 + (b & 1) * 4; }
int blk_y(int b) { return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4; }

void add_partition(int block, int w, int h, int pred_flags) {
  int pred[2][3][256] = {};
  const Slice& sl = slices[cur_slot];
  int ref_idx[2] = {0, 0};
  for (int list = 0; list < 2; list++)
    if ((pred_flags >> list) & 1)
      ref_idx[list] = cur_conceal ? 0 : range(0, (cur_field ? 2 : 1) * sl.refs - 1);
  for (int list = 0; list < 2; list++) {
    if (!((pred_flags >> list) & 1)) continue;
    int mvx = int(rng() % 128) - 64;
    int mvy = int(rng() % 128) - 64;
    // Luma window
    Window lw{};
    lw.chroma = 0;
    lw.list = list;
    lw.block = block;
    lw.width4 = w / 4 - 1;
    lw.height4 = h / 4 - 1;
    lw.mvx = mvx;
    lw.mvy = mvy;
    lw.pred_flags = pred_flags;
    lw.ref_idx[0] = ref_idx[0];
    lw.ref_idx[1] = ref_idx[1];
    lw.rows = h + 5;
    lw.cols = w + 5;
    int mwin[441] = {0};
    for (int r = 0; r < 24; r++)
      for (int c = 0; c < 24; c++) lw.s[r][c] = uint8_t(rng());
    for (int r = 0; r < lw.rows; r++)
      for (int c = 0; c < lw.cols; c++) mwin[r * 21 + c] = lw.s[r][c];
    ntv_luma_interp(mwin, w, h, mvx & 3, mvy & 3, pred[list][0]);
    windows.push_back(lw);
    // Chroma window, Cb and Cr pairs
    Window cw = lw;
    cw.chroma = 1;
    cw.rows = h / 2 + 1;
    cw.cols = 2 * (w / 2 + 1);
    int cwin[2][81] = {{0}};
    for (int r = 0; r < 24; r++)
      for (int c = 0; c < 24; c++) cw.s[r][c] = uint8_t(rng());
    for (int r = 0; r < cw.rows; r++)
      for (int c = 0; c < w / 2 + 1; c++) {
        cwin[0][r * 9 + c] = cw.s[r][2 * c];
        cwin[1][r * 9 + c] = cw.s[r][2 * c + 1];
      }
    ntv_chroma_interp(cwin[0], w / 2, h / 2, mvx & 7, mvy & 7, pred[list][1]);
    ntv_chroma_interp(cwin[1], w / 2, h / 2, mvx & 7, mvy & 7, pred[list][2]);
    windows.push_back(cw);
  }
  // Combine the lists with the weighting of the slice (8.4.2.3)
  Mode mode = cur_conceal ? MODE_DEFAULT : mode_of(sl);
  counts[mode] += 2 * ((pred_flags & 1) + (pred_flags >> 1));
  int implicit0 = 32, implicit1 = 32;
  if (pred_flags == 3 && mode == MODE_IMPLICIT) implicit_weights(sl, ref_idx[0], ref_idx[1], &implicit0, &implicit1);
  int x0 = blk_x(block), y0 = blk_y(block);
  for (int comp = 0; comp < 3; comp++) {
    int cw = comp ? w / 2 : w, ch = comp ? h / 2 : h, stride = comp ? 8 : 16;
    int log_wd = comp ? sl.chroma_denom : sl.luma_denom;
    int weight[2], offset[2];
    for (int list = 0; list < 2; list++) {
      const WeightEntry& e = sl.weight[list][entry_of(ref_idx[list])];
      weight[list] = 1 << log_wd;
      offset[list] = 0;
      if (comp == 0 && e.luma_flag) {
        weight[list] = e.luma_weight;
        offset[list] = e.luma_offset;
      } else if (comp != 0 && e.chroma_flag) {
        weight[list] = comp == 1 ? e.cb_weight : e.cr_weight;
        offset[list] = comp == 1 ? e.cb_offset : e.cr_offset;
      }
    }
    int out[256];
    int a[256], b[256];
    for (int y = 0; y < ch; y++)
      for (int x = 0; x < cw; x++) {
        a[y * cw + x] = pred[0][comp][y * stride + x];
        b[y * cw + x] = pred[1][comp][y * stride + x];
      }
    if (pred_flags == 3) {
      if (mode == MODE_IMPLICIT) {
        ntv_weight_bi(a, b, cw * ch, 5, implicit0, implicit1, 0, 0, out);
      } else if (mode == MODE_EXPLICIT) {
        ntv_weight_bi(a, b, cw * ch, log_wd, weight[0], weight[1], offset[0], offset[1], out);
      } else {
        ntv_weight_default(a, b, cw * ch, out);
      }
    } else {
      int list = (pred_flags == 1) ? 0 : 1;
      const int* p = list == 0 ? a : b;
      if (mode == MODE_EXPLICIT)
        ntv_weight_uni(p, cw * ch, log_wd, weight[list], offset[list], out);
      else
        for (int i = 0; i < cw * ch; i++) out[i] = p[i];
    }
    for (int y = 0; y < ch; y++)
      for (int x = 0; x < cw; x++) {
        if (comp == 0)
          expect[y0 + y][x0 + x] = out[y * cw + x];
        else
          expect[16 + y0 / 2 + y][(comp - 1) * 8 + x0 / 2 + x] = out[y * cw + x];
      }
  }
}

}  // namespace

extern "C" {

void tb_seed(int seed) {
  rng.seed(unsigned(seed) * 2654435761u + 7u);
  pic_structure = range(0, 2);
  pic_poc_top = range(-2000, 2000);
  pic_poc_bottom = pic_poc_top + range(-2, 2);
}

// An MBAFF frame: a frame picture whose field macroblocks read fields of its frame entries
void tb_mbaff() {
  pic_mbaff = 1;
  pic_structure = 0;
}

void tb_pic(int* structure, int* poc_top, int* poc_bottom) {
  *structure = pic_structure;
  *poc_top = pic_poc_top;
  *poc_bottom = pic_poc_bottom;
}

// New slice parameters for a slot: kind 0 P, 1 B, 2 P explicit, 3 B explicit, 4 B implicit
void tb_new_slice(int slot, int kind) {
  Slice& sl = slices[slot];
  sl.slice_type = (kind == 0 || kind == 2) ? 0 : 1;
  sl.weighted_pred = kind == 2 || (kind != 3 && range(0, 3) == 0);
  sl.bipred_idc = kind == 3 ? 1 : (kind == 4 ? 2 : (sl.slice_type == 1 ? 0 : range(0, 2)));
  sl.luma_denom = range(0, 7);
  sl.chroma_denom = range(0, 7);
  sl.refs = range(1, pic_mbaff ? 16 : 32);
  int cur = order_of(pic_structure, pic_poc_top, pic_poc_bottom);
  for (int list = 0; list < 2; list++)
    for (int i = 0; i < 32; i++) {
      WeightEntry& e = sl.weight[list][i];
      // Mostly weights near the denominator, sometimes the extremes that clip
      bool wild = range(0, 3) == 0;
      e.luma_weight = wild ? range(-128, 127) : (1 << sl.luma_denom) + range(-8, 8);
      e.cb_weight = wild ? range(-128, 127) : (1 << sl.chroma_denom) + range(-8, 8);
      e.cr_weight = wild ? range(-128, 127) : (1 << sl.chroma_denom) + range(-8, 8);
      e.luma_weight = clip3(-128, 127, e.luma_weight);
      e.cb_weight = clip3(-128, 127, e.cb_weight);
      e.cr_weight = clip3(-128, 127, e.cr_weight);
      e.luma_offset = wild ? range(-128, 127) : range(-10, 10);
      e.cb_offset = wild ? range(-128, 127) : range(-10, 10);
      e.cr_offset = wild ? range(-128, 127) : range(-10, 10);
      e.luma_flag = range(0, 4) != 0;
      e.chroma_flag = range(0, 4) != 0;
      RefEntry& r = sl.ref[list][i];
      int distance;
      switch (range(0, 7)) {
        case 0: distance = range(-3000, 3000); break;
        case 1: distance = 0; break;
        default: distance = range(-40, 40); break;
      }
      r.parity = pic_structure == 0 ? 0 : range(1, 2);
      r.poc_top = cur - distance + (r.parity == 2 ? range(-2, 2) : 0);
      r.poc_bottom = cur - distance + (r.parity == 1 ? range(-2, 2) : 0);
      if (r.parity == 0) r.poc_bottom = r.poc_top + range(pic_mbaff ? -2 : 0, 2);
      r.long_term = range(0, 11) == 0;
    }
}

void tb_slice(int slot, int* slice_type, int* weighted_pred, int* bipred_idc, int* luma_denom,
              int* chroma_denom) {
  const Slice& sl = slices[slot];
  *slice_type = sl.slice_type;
  *weighted_pred = sl.weighted_pred;
  *bipred_idc = sl.bipred_idc;
  *luma_denom = sl.luma_denom;
  *chroma_denom = sl.chroma_denom;
}

void tb_ref(int slot, int list, int i, int* poc_top, int* poc_bottom, int* parity, int* long_term) {
  const RefEntry& r = slices[slot].ref[list][i];
  *poc_top = r.poc_top;
  *poc_bottom = r.poc_bottom;
  *parity = r.parity;
  *long_term = r.long_term;
}

void tb_weight(int slot, int list, int i, int* luma_weight, int* luma_offset, int* cb_weight,
               int* cb_offset, int* cr_weight, int* cr_offset, int* luma_flag, int* chroma_flag) {
  const WeightEntry& e = slices[slot].weight[list][i];
  *luma_weight = e.luma_weight;
  *luma_offset = e.luma_offset;
  *cb_weight = e.cb_weight;
  *cb_offset = e.cb_offset;
  *cr_weight = e.cr_weight;
  *cr_offset = e.cr_offset;
  *luma_flag = e.luma_flag;
  *chroma_flag = e.chroma_flag;
}

int tb_count(int i) { return counts[i]; }

// Build one macroblock: shape 0 16x16, 1 16x8, 2 8x16, 3 8x8, 4 4x4, 5 random sub-partitions.
// A P slice or a concealed macroblock uses list 0 only, and a concealed one is a frame macroblock.
int tb_new_mb(int shape, int bi_all, int slot, int conceal, int field, int bottom) {
  windows.clear();
  cur_slot = slot;
  cur_conceal = conceal;
  cur_field = pic_mbaff && field && !conceal;
  cur_bottom = bottom;
  bool p_only = conceal || slices[slot].slice_type == 0;
  auto flags = [&]() { return p_only ? 1 : (bi_all ? 3 : int(1 + rng() % 3)); };
  switch (shape) {
    case 0: add_partition(0, 16, 16, flags()); break;
    case 1: add_partition(0, 16, 8, flags()); add_partition(8, 16, 8, flags()); break;
    case 2: add_partition(0, 8, 16, flags()); add_partition(4, 8, 16, flags()); break;
    case 3: for (int i = 0; i < 4; i++) add_partition(4 * i, 8, 8, flags()); break;
    case 4: for (int b = 0; b < 16; b++) add_partition(b, 4, 4, flags()); break;
    default:
      for (int i = 0; i < 4; i++) {
        int f = flags();
        switch (rng() % 4) {
          case 0: add_partition(4 * i, 8, 8, f); break;
          case 1: add_partition(4 * i, 8, 4, f); add_partition(4 * i + 2, 8, 4, f); break;
          case 2: add_partition(4 * i, 4, 8, f); add_partition(4 * i + 1, 4, 8, f); break;
          default: for (int k = 0; k < 4; k++) add_partition(4 * i + k, 4, 4, f); break;
        }
      }
  }
  return int(windows.size());
}

int tb_win_beats(int i) { return (windows[unsigned(i)].rows + 8) / 9; }

void tb_win_info(int i, int* chroma, int* list, int* block, int* width4, int* height4, int* mvx, int* mvy,
                 int* pred_flags, int* ref_idx0, int* ref_idx1) {
  const Window& w = windows[unsigned(i)];
  *pred_flags = w.pred_flags;
  *ref_idx0 = w.ref_idx[0];
  *ref_idx1 = w.ref_idx[1];
  *chroma = w.chroma;
  *list = w.list;
  *block = w.block;
  *width4 = w.width4;
  *height4 = w.height4;
  *mvx = w.mvx;
  *mvy = w.mvy;
}

// Nine rows of 24 samples starting at row 9 * beat
void tb_win_beat(int i, int beat, svBitVecVal* samples) {
  const Window& w = windows[unsigned(i)];
  for (int k = 0; k < 54; k++) samples[k] = 0;
  for (int r = 0; r < 9; r++)
    for (int c = 0; c < 24; c++) {
      int row = 9 * beat + r;
      uint32_t v = row < 24 ? w.s[row][c] : 0;
      int bit = (r * 24 + c) * 8;
      samples[bit / 32] |= v << (bit % 32);
    }
}

// Compare one written row with the expected prediction
int tb_check_row(int row, const svBitVecVal* data) {
  int bad = 0;
  for (int x = 0; x < 16; x++) {
    int got = int((data[x / 4] >> (8 * (x % 4))) & 0xff);
    if (got != expect[row][x]) {
      if (bad == 0) std::printf("inter: row %d sample %d is %d, model gives %d\n", row, x, got, expect[row][x]);
      bad++;
    }
  }
  return bad;
}
}
