// Reconstruction reference functions
#include "ntv_recon_dpi.h"

#include <cstdlib>

namespace {

int clip3(int low, int high, int value) {
  return value < low ? low : (value > high ? high : value);
}

int clip1(int value) { return clip3(0, 255, value); }

// Keep a value in the 20-bit two's complement range of the transform datapath (pixel path
// notes, ntv_itq). Conforming streams never reach the wrap.
int wrap20(long long value) {
  long long low = value & 0xFFFFF;
  return int(low >= 0x80000 ? low - 0x100000 : low);
}

// The residual is the low 16 bits of the rounded transform output
int residual16(int value) {
  int low = value & 0xFFFF;
  return low >= 0x8000 ? low - 0x10000 : low;
}

// Table 8-15
const int kChromaQpTable[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

// normAdjust4x4 columns (8-315)
const int kNorm4x4[6][3] = {{10, 16, 13}, {11, 18, 14}, {13, 20, 16},
                            {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};

// normAdjust8x8 columns (8-318)
const int kNorm8x8[6][6] = {{20, 18, 32, 19, 25, 24}, {22, 19, 35, 21, 28, 26},
                            {26, 23, 42, 24, 33, 31}, {28, 25, 45, 26, 35, 33},
                            {32, 28, 51, 30, 40, 38}, {36, 32, 58, 34, 46, 43}};

// Table 8-16, indexA and indexB 16 to 51 (below 16 both are zero)
const int kAlpha[36] = {4,  4,  5,  6,  7,  8,   9,   10,  12,  13,  15,  17,
                        20, 22, 25, 28, 32, 36,  40,  45,  50,  56,  63,  71,
                        80, 90, 101, 113, 127, 144, 162, 182, 203, 226, 255, 255};
const int kBeta[36] = {2,  2,  2,  3,  3,  3,  3,  4,  4,  4,  6,  6,
                       7,  7,  8,  8,  9,  9,  10, 10, 11, 11, 12, 12,
                       13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18};

// Table 8-17, indexA 17 to 51 for bS 1, 2 and 3 (below 17 all zero)
const int kTc0[35][3] = {
    {0, 0, 1},   {0, 0, 1},   {0, 0, 1},   {0, 0, 1},    {0, 1, 1},
    {0, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 1},    {1, 1, 1},
    {1, 1, 2},   {1, 1, 2},   {1, 1, 2},   {1, 1, 2},    {1, 2, 3},
    {1, 2, 3},   {2, 2, 3},   {2, 2, 4},   {2, 3, 4},    {2, 3, 4},
    {3, 3, 5},   {3, 4, 6},   {3, 4, 6},   {4, 5, 7},    {4, 5, 8},
    {4, 6, 9},   {5, 7, 10},  {6, 8, 11},  {6, 8, 13},   {7, 10, 14},
    {8, 11, 16}, {9, 12, 18}, {10, 13, 20}, {11, 15, 23}, {13, 17, 25}};

int level_scale_4x4(int qp, int weight, int row, int col) {
  int m = qp % 6;
  int norm;
  if ((row & 1) == 0 && (col & 1) == 0) {
    norm = kNorm4x4[m][0];
  } else if ((row & 1) == 1 && (col & 1) == 1) {
    norm = kNorm4x4[m][1];
  } else {
    norm = kNorm4x4[m][2];
  }
  return weight * norm;
}

int level_scale_8x8(int qp, int weight, int row, int col) {
  int m = qp % 6;
  int column;
  if (row % 4 == 0 && col % 4 == 0) {
    column = 0;
  } else if (row % 2 == 1 && col % 2 == 1) {
    column = 1;
  } else if (row % 4 == 2 && col % 4 == 2) {
    column = 2;
  } else if ((row % 4 == 0 && col % 2 == 1) || (row % 2 == 1 && col % 4 == 0)) {
    column = 3;
  } else if ((row % 4 == 0 && col % 4 == 2) || (row % 4 == 2 && col % 4 == 0)) {
    column = 4;
  } else {
    column = 5;
  }
  return weight * kNorm8x8[m][column];
}

void butterfly_4(const int in[4], int out[4]) {
  int e0 = wrap20(in[0] + in[2]);
  int e1 = wrap20(in[0] - in[2]);
  int e2 = wrap20((in[1] >> 1) - in[3]);
  int e3 = wrap20(in[1] + (in[3] >> 1));
  out[0] = wrap20(e0 + e3);
  out[1] = wrap20(e1 + e2);
  out[2] = wrap20(e1 - e2);
  out[3] = wrap20(e0 - e3);
}

void butterfly_8(const int d[8], int out[8]) {
  int a0 = wrap20(d[0] + d[4]);
  int a4 = wrap20(d[0] - d[4]);
  int a2 = wrap20((d[2] >> 1) - d[6]);
  int a6 = wrap20(d[2] + (d[6] >> 1));
  int b0 = wrap20(a0 + a6);
  int b2 = wrap20(a4 + a2);
  int b4 = wrap20(a4 - a2);
  int b6 = wrap20(a0 - a6);
  int a1 = wrap20(-d[3] + d[5] - d[7] - (d[7] >> 1));
  int a3 = wrap20(d[1] + d[7] - d[3] - (d[3] >> 1));
  int a5 = wrap20(-d[1] + d[7] + d[5] + (d[5] >> 1));
  int a7 = wrap20(d[3] + d[5] + d[1] + (d[1] >> 1));
  int b1 = wrap20(a1 + (a7 >> 2));
  int b7 = wrap20(a7 - (a1 >> 2));
  int b3 = wrap20(a3 + (a5 >> 2));
  int b5 = wrap20((a3 >> 2) - a5);
  out[0] = wrap20(b0 + b7);
  out[1] = wrap20(b2 + b5);
  out[2] = wrap20(b4 + b3);
  out[3] = wrap20(b6 + b1);
  out[4] = wrap20(b6 - b1);
  out[5] = wrap20(b4 - b3);
  out[6] = wrap20(b2 - b5);
  out[7] = wrap20(b0 - b7);
}

// Neighbor access for the directional 4x4 and 8x8 modes. top[x] is
// P[x,-1] for x = -1 .. 2N-1, left[y] is P[-1,y] for y = -1 .. N-1.
struct Edge {
  int top[17];
  int left[9];
  int t(int x) const { return top[x + 1]; }
  int l(int y) const { return left[y + 1]; }
};

void predict_directional(int mode, int size, const Edge& p, int avail,
                         int* pred) {
  int last = size - 1;
  for (int y = 0; y < size; y++) {
    for (int x = 0; x < size; x++) {
      int value = 128;
      switch (mode) {
        case 0:
          value = p.t(x);
          break;
        case 1:
          value = p.l(y);
          break;
        case 2: {
          int sum_top = 0;
          int sum_left = 0;
          for (int i = 0; i < size; i++) {
            sum_top += p.t(i);
            sum_left += p.l(i);
          }
          int shift = size == 4 ? 2 : 3;
          bool left = avail & NTV_AVAIL_LEFT;
          bool top = avail & NTV_AVAIL_TOP;
          if (left && top) {
            value = (sum_top + sum_left + size) >> (shift + 1);
          } else if (left) {
            value = (sum_left + size / 2) >> shift;
          } else if (top) {
            value = (sum_top + size / 2) >> shift;
          }
          break;
        }
        case 3:
          if (x == last && y == last) {
            value = (p.t(2 * size - 2) + 3 * p.t(2 * size - 1) + 2) >> 2;
          } else {
            value = (p.t(x + y) + 2 * p.t(x + y + 1) + p.t(x + y + 2) + 2) >> 2;
          }
          break;
        case 4:
          if (x > y) {
            value = (p.t(x - y - 2) + 2 * p.t(x - y - 1) + p.t(x - y) + 2) >> 2;
          } else if (x < y) {
            value = (p.l(y - x - 2) + 2 * p.l(y - x - 1) + p.l(y - x) + 2) >> 2;
          } else {
            value = (p.t(0) + 2 * p.t(-1) + p.l(0) + 2) >> 2;
          }
          break;
        case 5: {
          int z = 2 * x - y;
          int base = x - (y >> 1);
          if (z >= 0 && (z & 1) == 0) {
            value = (p.t(base - 1) + p.t(base) + 1) >> 1;
          } else if (z >= 0) {
            value = (p.t(base - 2) + 2 * p.t(base - 1) + p.t(base) + 2) >> 2;
          } else if (z == -1) {
            value = (p.l(0) + 2 * p.t(-1) + p.t(0) + 2) >> 2;
          } else {
            int k = y - 2 * x;
            value = (p.l(k - 1) + 2 * p.l(k - 2) + p.l(k - 3) + 2) >> 2;
          }
          break;
        }
        case 6: {
          int z = 2 * y - x;
          int base = y - (x >> 1);
          if (z >= 0 && (z & 1) == 0) {
            value = (p.l(base - 1) + p.l(base) + 1) >> 1;
          } else if (z >= 0) {
            value = (p.l(base - 2) + 2 * p.l(base - 1) + p.l(base) + 2) >> 2;
          } else if (z == -1) {
            value = (p.l(0) + 2 * p.t(-1) + p.t(0) + 2) >> 2;
          } else {
            int k = x - 2 * y;
            value = (p.t(k - 1) + 2 * p.t(k - 2) + p.t(k - 3) + 2) >> 2;
          }
          break;
        }
        case 7: {
          int base = x + (y >> 1);
          if ((y & 1) == 0) {
            value = (p.t(base) + p.t(base + 1) + 1) >> 1;
          } else {
            value = (p.t(base) + 2 * p.t(base + 1) + p.t(base + 2) + 2) >> 2;
          }
          break;
        }
        case 8: {
          int z = x + 2 * y;
          int base = y + (x >> 1);
          int limit = 2 * size - 3;
          if (z < limit && (z & 1) == 0) {
            value = (p.l(base) + p.l(base + 1) + 1) >> 1;
          } else if (z < limit) {
            value = (p.l(base) + 2 * p.l(base + 1) + p.l(base + 2) + 2) >> 2;
          } else if (z == limit) {
            value = (p.l(last - 1) + 3 * p.l(last) + 2) >> 2;
          } else {
            value = p.l(last);
          }
          break;
        }
        default:
          break;
      }
      pred[y * size + x] = value;
    }
  }
}

int six_tap(int a, int b, int c, int d, int e, int f) {
  return a - 5 * b + 20 * c + 20 * d - 5 * e + f;
}

}  // namespace

extern "C" {

int ntv_chroma_qp(int qp_y, int offset) {
  int index = clip3(0, 51, qp_y + offset);
  return index < 30 ? index : kChromaQpTable[index - 30];
}

void ntv_dequant_4x4(const int coef[16], int qp, const int weight[16],
                     int skip_dc, int out[16]) {
  for (int i = 0; i < 16; i++) {
    int row = i >> 2;
    int col = i & 3;
    if (i == 0 && skip_dc) {
      out[0] = coef[0];
      continue;
    }
    long long scaled = (long long)coef[i] * level_scale_4x4(qp, weight[i], row, col);
    if (qp >= 24) {
      out[i] = wrap20(scaled * (1 << (qp / 6 - 4)));
    } else {
      out[i] = wrap20((scaled + (1 << (3 - qp / 6))) >> (4 - qp / 6));
    }
  }
}

void ntv_itrans_4x4(const int in[16], int out[16]) {
  int temp[16];

  // Transform rows, then columns
  for (int row = 0; row < 4; row++) {
    butterfly_4(&in[row * 4], &temp[row * 4]);
  }
  for (int col = 0; col < 4; col++) {
    int column[4];
    int result[4];
    for (int k = 0; k < 4; k++) column[k] = temp[k * 4 + col];
    butterfly_4(column, result);
    for (int k = 0; k < 4; k++) out[k * 4 + col] = residual16(wrap20(result[k] + 32) >> 6);
  }
}

void ntv_dequant_8x8(const int coef[64], int qp, const int weight[64],
                     int out[64]) {
  for (int i = 0; i < 64; i++) {
    long long scaled = (long long)coef[i] * level_scale_8x8(qp, weight[i], i >> 3, i & 7);
    if (qp >= 36) {
      out[i] = wrap20(scaled * (1 << (qp / 6 - 6)));
    } else {
      out[i] = wrap20((scaled + (1 << (5 - qp / 6))) >> (6 - qp / 6));
    }
  }
}

void ntv_itrans_8x8(const int in[64], int out[64]) {
  int temp[64];
  for (int row = 0; row < 8; row++) {
    butterfly_8(&in[row * 8], &temp[row * 8]);
  }
  for (int col = 0; col < 8; col++) {
    int column[8];
    int result[8];
    for (int k = 0; k < 8; k++) column[k] = temp[k * 8 + col];
    butterfly_8(column, result);
    for (int k = 0; k < 8; k++) out[k * 8 + col] = residual16(wrap20(result[k] + 32) >> 6);
  }
}

void ntv_luma_dc(const int coef[16], int qp, int weight_dc, int out[16]) {
  static const int kH[4][4] = {
      {1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
  int temp[16];
  int f[16];

  // Hadamard on both sides
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int sum = 0;
      for (int k = 0; k < 4; k++) sum += kH[i][k] * coef[k * 4 + j];
      temp[i * 4 + j] = wrap20(sum);
    }
  }
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int sum = 0;
      for (int k = 0; k < 4; k++) sum += temp[i * 4 + k] * kH[k][j];
      f[i * 4 + j] = wrap20(sum);
    }
  }

  // Scale with the DC level scale
  int scale = level_scale_4x4(qp, weight_dc, 0, 0);
  for (int i = 0; i < 16; i++) {
    long long product = (long long)f[i] * scale;
    if (qp >= 36) {
      out[i] = wrap20(product * (1 << (qp / 6 - 6)));
    } else {
      out[i] = wrap20((product + (1 << (5 - qp / 6))) >> (6 - qp / 6));
    }
  }
}

void ntv_chroma_dc(const int coef[4], int qp, int weight_dc, int out[4]) {
  int f[4];
  f[0] = wrap20(coef[0] + coef[1] + coef[2] + coef[3]);
  f[1] = wrap20(coef[0] - coef[1] + coef[2] - coef[3]);
  f[2] = wrap20(coef[0] + coef[1] - coef[2] - coef[3]);
  f[3] = wrap20(coef[0] - coef[1] - coef[2] + coef[3]);
  int scale = level_scale_4x4(qp, weight_dc, 0, 0);
  for (int i = 0; i < 4; i++) {
    out[i] = wrap20((((long long)f[i] * scale) * (1 << (qp / 6))) >> 5);
  }
}

void ntv_residual_4x4(const int coef[16], int qp, const int weight[16],
                      int has_dc, int dc, int out[16]) {
  int scaled[16];
  int input[16];
  for (int i = 0; i < 16; i++) input[i] = coef[i];
  if (has_dc) input[0] = dc;
  ntv_dequant_4x4(input, qp, weight, has_dc, scaled);
  ntv_itrans_4x4(scaled, out);
}

void ntv_intra_4x4(int mode, const int nb[13], int avail, int pred[16]) {
  Edge edge;
  edge.top[0] = nb[0];
  edge.left[0] = nb[0];
  for (int x = 0; x < 8; x++) edge.top[x + 1] = nb[1 + x];
  if (!(avail & NTV_AVAIL_TOP_RIGHT)) {
    for (int x = 4; x < 8; x++) edge.top[x + 1] = nb[4];
  }
  for (int y = 0; y < 4; y++) edge.left[y + 1] = nb[9 + y];
  predict_directional(mode, 4, edge, avail, pred);
}

void ntv_intra_8x8(int mode, const int nb[25], int avail, int pred[64]) {
  int top[16];
  int left[8];
  bool has_top = avail & NTV_AVAIL_TOP;
  bool has_left = avail & NTV_AVAIL_LEFT;
  bool has_corner = avail & NTV_AVAIL_TOP_LEFT;
  int corner = nb[0];

  // Substitute a missing top right
  for (int x = 0; x < 16; x++) top[x] = nb[1 + x];
  if (!(avail & NTV_AVAIL_TOP_RIGHT)) {
    for (int x = 8; x < 16; x++) top[x] = nb[8];
  }
  for (int y = 0; y < 8; y++) left[y] = nb[17 + y];

  // Filter the reference samples (8.3.2.2.1)
  Edge edge;
  for (int i = 0; i < 17; i++) edge.top[i] = 0;
  for (int i = 0; i < 9; i++) edge.left[i] = 0;
  if (has_top) {
    edge.top[1] = has_corner ? (corner + 2 * top[0] + top[1] + 2) >> 2
                             : (3 * top[0] + top[1] + 2) >> 2;
    for (int x = 1; x < 15; x++) {
      edge.top[x + 1] = (top[x - 1] + 2 * top[x] + top[x + 1] + 2) >> 2;
    }
    edge.top[16] = (top[14] + 3 * top[15] + 2) >> 2;
  }
  if (has_corner) {
    int filtered;
    if (has_top && has_left) {
      filtered = (top[0] + 2 * corner + left[0] + 2) >> 2;
    } else if (has_top) {
      filtered = (3 * corner + top[0] + 2) >> 2;
    } else if (has_left) {
      filtered = (3 * corner + left[0] + 2) >> 2;
    } else {
      filtered = corner;
    }
    edge.top[0] = filtered;
    edge.left[0] = filtered;
  }
  if (has_left) {
    edge.left[1] = has_corner ? (corner + 2 * left[0] + left[1] + 2) >> 2
                              : (3 * left[0] + left[1] + 2) >> 2;
    for (int y = 1; y < 7; y++) {
      edge.left[y + 1] = (left[y - 1] + 2 * left[y] + left[y + 1] + 2) >> 2;
    }
    edge.left[8] = (left[6] + 3 * left[7] + 2) >> 2;
  }
  predict_directional(mode, 8, edge, avail, pred);
}

void ntv_intra_16x16(int mode, const int top[16], const int left[16],
                     int corner, int avail, int pred[256]) {
  bool has_top = avail & NTV_AVAIL_TOP;
  bool has_left = avail & NTV_AVAIL_LEFT;
  int dc = 128;
  int a = 0;
  int b = 0;
  int c = 0;
  if (mode == 2) {
    int sum_top = 0;
    int sum_left = 0;
    for (int i = 0; i < 16; i++) {
      sum_top += top[i];
      sum_left += left[i];
    }
    if (has_top && has_left) {
      dc = (sum_top + sum_left + 16) >> 5;
    } else if (has_left) {
      dc = (sum_left + 8) >> 4;
    } else if (has_top) {
      dc = (sum_top + 8) >> 4;
    }
  } else if (mode == 3) {
    int h = 0;
    int v = 0;
    for (int k = 0; k < 8; k++) {
      int top_low = 6 - k < 0 ? corner : top[6 - k];
      int left_low = 6 - k < 0 ? corner : left[6 - k];
      h += (k + 1) * (top[8 + k] - top_low);
      v += (k + 1) * (left[8 + k] - left_low);
    }
    a = 16 * (left[15] + top[15]);
    b = (5 * h + 32) >> 6;
    c = (5 * v + 32) >> 6;
  }
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      int value;
      switch (mode) {
        case 0:
          value = top[x];
          break;
        case 1:
          value = left[y];
          break;
        case 2:
          value = dc;
          break;
        default:
          value = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
          break;
      }
      pred[y * 16 + x] = value;
    }
  }
}

void ntv_intra_chroma(int mode, const int top[8], const int left[8],
                      int corner, int avail, int pred[64]) {
  bool has_top = avail & NTV_AVAIL_TOP;
  bool has_left = avail & NTV_AVAIL_LEFT;
  if (mode == 0) {
    for (int block_y = 0; block_y < 2; block_y++) {
      for (int block_x = 0; block_x < 2; block_x++) {
        int sum_top = 0;
        int sum_left = 0;
        for (int i = 0; i < 4; i++) {
          sum_top += top[block_x * 4 + i];
          sum_left += left[block_y * 4 + i];
        }
        int dc = 128;
        bool prefer_top = block_x > 0 && block_y == 0;
        bool prefer_left = block_x == 0 && block_y > 0;
        if (prefer_top) {
          if (has_top) {
            dc = (sum_top + 2) >> 2;
          } else if (has_left) {
            dc = (sum_left + 2) >> 2;
          }
        } else if (prefer_left) {
          if (has_left) {
            dc = (sum_left + 2) >> 2;
          } else if (has_top) {
            dc = (sum_top + 2) >> 2;
          }
        } else if (has_top && has_left) {
          dc = (sum_top + sum_left + 4) >> 3;
        } else if (has_left) {
          dc = (sum_left + 2) >> 2;
        } else if (has_top) {
          dc = (sum_top + 2) >> 2;
        }
        for (int y = 0; y < 4; y++) {
          for (int x = 0; x < 4; x++) {
            pred[(block_y * 4 + y) * 8 + block_x * 4 + x] = dc;
          }
        }
      }
    }
    return;
  }
  int a = 0;
  int b = 0;
  int c = 0;
  if (mode == 3) {
    int h = 0;
    int v = 0;
    for (int k = 0; k < 4; k++) {
      int top_low = 2 - k < 0 ? corner : top[2 - k];
      int left_low = 2 - k < 0 ? corner : left[2 - k];
      h += (k + 1) * (top[4 + k] - top_low);
      v += (k + 1) * (left[4 + k] - left_low);
    }
    a = 16 * (left[7] + top[7]);
    b = (34 * h + 32) >> 6;
    c = (34 * v + 32) >> 6;
  }
  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) {
      int value;
      if (mode == 1) {
        value = left[y];
      } else if (mode == 2) {
        value = top[x];
      } else {
        value = clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
      }
      pred[y * 8 + x] = value;
    }
  }
}

void ntv_luma_interp(const int win[441], int w, int h, int xfrac, int yfrac,
                     int pred[256]) {
  const int stride = NTV_LUMA_WIN;
  auto full = [&](int x, int y) { return win[(y + 2) * stride + x + 2]; };

  // Half samples: b at (x + 1/2, y), h at (x, y + 1/2), j at the center
  auto b1 = [&](int x, int y) {
    return six_tap(full(x - 2, y), full(x - 1, y), full(x, y), full(x + 1, y),
                   full(x + 2, y), full(x + 3, y));
  };
  auto h1 = [&](int x, int y) {
    return six_tap(full(x, y - 2), full(x, y - 1), full(x, y), full(x, y + 1),
                   full(x, y + 2), full(x, y + 3));
  };
  auto half_b = [&](int x, int y) { return clip1((b1(x, y) + 16) >> 5); };
  auto half_h = [&](int x, int y) { return clip1((h1(x, y) + 16) >> 5); };
  auto half_j = [&](int x, int y) {
    int j1 = six_tap(b1(x, y - 2), b1(x, y - 1), b1(x, y), b1(x, y + 1),
                     b1(x, y + 2), b1(x, y + 3));
    return clip1((j1 + 512) >> 10);
  };

  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      int g = full(x, y);
      int value = g;
      switch (yfrac * 4 + xfrac) {
        case 0:
          value = g;
          break;
        case 1:  // a
          value = (g + half_b(x, y) + 1) >> 1;
          break;
        case 2:  // b
          value = half_b(x, y);
          break;
        case 3:  // c
          value = (full(x + 1, y) + half_b(x, y) + 1) >> 1;
          break;
        case 4:  // d
          value = (g + half_h(x, y) + 1) >> 1;
          break;
        case 5:  // e
          value = (half_b(x, y) + half_h(x, y) + 1) >> 1;
          break;
        case 6:  // f
          value = (half_b(x, y) + half_j(x, y) + 1) >> 1;
          break;
        case 7:  // g
          value = (half_b(x, y) + half_h(x + 1, y) + 1) >> 1;
          break;
        case 8:  // h
          value = half_h(x, y);
          break;
        case 9:  // i
          value = (half_h(x, y) + half_j(x, y) + 1) >> 1;
          break;
        case 10:  // j
          value = half_j(x, y);
          break;
        case 11:  // k
          value = (half_j(x, y) + half_h(x + 1, y) + 1) >> 1;
          break;
        case 12:  // n
          value = (full(x, y + 1) + half_h(x, y) + 1) >> 1;
          break;
        case 13:  // p
          value = (half_h(x, y) + half_b(x, y + 1) + 1) >> 1;
          break;
        case 14:  // q
          value = (half_j(x, y) + half_b(x, y + 1) + 1) >> 1;
          break;
        default:  // r
          value = (half_h(x + 1, y) + half_b(x, y + 1) + 1) >> 1;
          break;
      }
      pred[y * 16 + x] = value;
    }
  }
}

void ntv_chroma_interp(const int win[81], int w, int h, int xfrac, int yfrac,
                       int pred[64]) {
  const int stride = NTV_CHROMA_WIN;
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      int a = win[y * stride + x];
      int b = win[y * stride + x + 1];
      int c = win[(y + 1) * stride + x];
      int d = win[(y + 1) * stride + x + 1];
      pred[y * 8 + x] = ((8 - xfrac) * (8 - yfrac) * a + xfrac * (8 - yfrac) * b +
                         (8 - xfrac) * yfrac * c + xfrac * yfrac * d + 32) >>
                        6;
    }
  }
}

void ntv_weight_default(const int pred0[256], const int pred1[256], int n,
                        int out[256]) {
  for (int i = 0; i < n; i++) out[i] = (pred0[i] + pred1[i] + 1) >> 1;
}

void ntv_weight_uni(const int pred[256], int n, int log_wd, int weight,
                    int offset, int out[256]) {
  for (int i = 0; i < n; i++) {
    if (log_wd >= 1) {
      out[i] = clip1(((pred[i] * weight + (1 << (log_wd - 1))) >> log_wd) +
                     offset);
    } else {
      out[i] = clip1(pred[i] * weight + offset);
    }
  }
}

void ntv_weight_bi(const int pred0[256], const int pred1[256], int n,
                   int log_wd, int weight0, int weight1, int offset0,
                   int offset1, int out[256]) {
  for (int i = 0; i < n; i++) {
    out[i] = clip1(((pred0[i] * weight0 + pred1[i] * weight1 + (1 << log_wd)) >>
                    (log_wd + 1)) +
                   ((offset0 + offset1 + 1) >> 1));
  }
}

int ntv_deblock_alpha(int index_a) {
  return index_a < 16 ? 0 : kAlpha[clip3(16, 51, index_a) - 16];
}

int ntv_deblock_beta(int index_b) {
  return index_b < 16 ? 0 : kBeta[clip3(16, 51, index_b) - 16];
}

int ntv_deblock_tc0(int index_a, int bs) {
  if (index_a < 17 || bs < 1 || bs > 3) return 0;
  return kTc0[clip3(17, 51, index_a) - 17][bs - 1];
}

void ntv_deblock_line(int chroma, int bs, int index_a, int index_b, int s[8]) {
  int alpha = ntv_deblock_alpha(index_a);
  int beta = ntv_deblock_beta(index_b);
  int p3 = s[0], p2 = s[1], p1 = s[2], p0 = s[3];
  int q0 = s[4], q1 = s[5], q2 = s[6], q3 = s[7];
  if (bs == 0) return;
  if (!(std::abs(p0 - q0) < alpha && std::abs(p1 - p0) < beta &&
        std::abs(q1 - q0) < beta)) {
    return;
  }
  int ap = std::abs(p2 - p0);
  int aq = std::abs(q2 - q0);

  // Strong filter for bS 4
  if (bs == 4) {
    if (!chroma && ap < beta && std::abs(p0 - q0) < ((alpha >> 2) + 2)) {
      s[3] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3;
      s[2] = (p2 + p1 + p0 + q0 + 2) >> 2;
      s[1] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3;
    } else {
      s[3] = (2 * p1 + p0 + q1 + 2) >> 2;
    }
    if (!chroma && aq < beta && std::abs(p0 - q0) < ((alpha >> 2) + 2)) {
      s[4] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3;
      s[5] = (p0 + q0 + q1 + q2 + 2) >> 2;
      s[6] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3;
    } else {
      s[4] = (2 * q1 + q0 + p1 + 2) >> 2;
    }
    return;
  }

  // Normal filter for bS 1 to 3
  int tc0 = ntv_deblock_tc0(index_a, bs);
  int tc = chroma ? tc0 + 1 : tc0 + (ap < beta ? 1 : 0) + (aq < beta ? 1 : 0);
  int delta = clip3(-tc, tc, (((q0 - p0) * 4) + (p1 - q1) + 4) >> 3);
  s[3] = clip1(p0 + delta);
  s[4] = clip1(q0 - delta);
  if (!chroma) {
    if (ap < beta) {
      s[2] = p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 * 2)) >> 1);
    }
    if (aq < beta) {
      s[5] = q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 * 2)) >> 1);
    }
  }
}

void ntv_deblock_edge(int chroma, const int bs[16], int n, int qp_p, int qp_q,
                      int offset_a, int offset_b, int s[128]) {
  int qp_average = (qp_p + qp_q + 1) >> 1;
  int index_a = clip3(0, 51, qp_average + offset_a);
  int index_b = clip3(0, 51, qp_average + offset_b);
  for (int line = 0; line < n; line++) {
    ntv_deblock_line(chroma, bs[line], index_a, index_b, &s[line * 8]);
  }
}

}  // extern "C"
