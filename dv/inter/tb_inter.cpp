// Windows and expected prediction for the ntv_inter testbench
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "ntv_recon_dpi.h"
#include "svdpi.h"

namespace {

struct Window {
  int chroma, list, block, width4, height4, mvx, mvy;
  int rows, cols;
  uint8_t s[24][24];
};

std::mt19937 rng;
std::vector<Window> windows;
int expect[24][16];

int blk_x(int b) { return ((b >> 2) & 1) * 8 + (b & 1) * 4; }
int blk_y(int b) { return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4; }

void add_partition(int block, int w, int h, int pred_flags) {
  int pred[2][3][256];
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
  // Combine the lists
  int x0 = blk_x(block), y0 = blk_y(block);
  for (int comp = 0; comp < 3; comp++) {
    int cw = comp ? w / 2 : w, ch = comp ? h / 2 : h, stride = comp ? 8 : 16;
    int out[256];
    if (pred_flags == 3) {
      int a[256], b[256];
      for (int y = 0; y < ch; y++)
        for (int x = 0; x < cw; x++) {
          a[y * cw + x] = pred[0][comp][y * stride + x];
          b[y * cw + x] = pred[1][comp][y * stride + x];
        }
      ntv_weight_default(a, b, cw * ch, out);
    } else {
      int list = (pred_flags == 1) ? 0 : 1;
      for (int y = 0; y < ch; y++)
        for (int x = 0; x < cw; x++) out[y * cw + x] = pred[list][comp][y * stride + x];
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

void tb_seed(int seed) { rng.seed(unsigned(seed) * 2654435761u + 7u); }

// Build one macroblock: shape 0 16x16, 1 16x8, 2 8x16, 3 8x8, 4 4x4, 5 random sub-partitions
int tb_new_mb(int shape, int bi_all) {
  windows.clear();
  auto flags = [&]() { return bi_all ? 3 : int(1 + rng() % 3); };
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

void tb_win_info(int i, int* chroma, int* list, int* block, int* width4, int* height4, int* mvx, int* mvy) {
  const Window& w = windows[unsigned(i)];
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
