// Reconstruction reference functions
#ifndef NTV_RECON_DPI_H
#define NTV_RECON_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

// Every array is a plain int array in raster order, so each function can be
// imported through DPI-C with fixed-size "int" array arguments.

// Chroma QP (Table 8-15) from QP_Y and chroma_qp_index_offset
int ntv_chroma_qp(int qp_y, int offset);

// Dequantize a 4x4 block (8.5.12.1). weight holds the scaling list in raster
// order (all 16 for a flat list). With skip_dc set, position 0 is left as is
// because it carries an already scaled DC (Intra16x16 and chroma AC).
void ntv_dequant_4x4(const int coef[16], int qp, const int weight[16],
                     int skip_dc, int out[16]);

// Inverse 4x4 transform with the final (x + 32) >> 6 (8.5.12.2)
void ntv_itrans_4x4(const int in[16], int out[16]);

// Dequantize an 8x8 block (8.5.13.1) with its raster scaling list
void ntv_dequant_8x8(const int coef[64], int qp, const int weight[64],
                     int out[64]);

// Inverse 8x8 transform with the final (x + 32) >> 6 (8.5.13.2)
void ntv_itrans_8x8(const int in[64], int out[64]);

// Intra16x16 luma DC: inverse Hadamard and scaling (8.5.10). weight_dc is
// entry 0 of the Intra Y 4x4 list. The result is the DC of each 4x4 block in
// raster order of the 4x4 DC matrix.
void ntv_luma_dc(const int coef[16], int qp, int weight_dc, int out[16]);

// Chroma DC for 4:2:0: 2x2 transform and scaling (8.5.11), qp is QP'c
void ntv_chroma_dc(const int coef[4], int qp, int weight_dc, int out[4]);

// Full residual of one 4x4 block: dequantization, optional DC and transform
void ntv_residual_4x4(const int coef[16], int qp, const int weight[16],
                      int has_dc, int dc, int out[16]);

// Availability bits of the neighbor arguments below
#define NTV_AVAIL_LEFT 1
#define NTV_AVAIL_TOP 2
#define NTV_AVAIL_TOP_RIGHT 4
#define NTV_AVAIL_TOP_LEFT 8

// Intra 4x4 prediction (8.3.1.2). nb[0] is P[-1,-1], nb[1..8] P[0..7,-1],
// nb[9..12] P[-1,0..3]. A missing top right is substituted from P[3,-1].
void ntv_intra_4x4(int mode, const int nb[13], int avail, int pred[16]);

// Intra 8x8 prediction with reference sample filtering (8.3.2). nb[0] is
// P[-1,-1], nb[1..16] P[0..15,-1], nb[17..24] P[-1,0..7].
void ntv_intra_8x8(int mode, const int nb[25], int avail, int pred[64]);

// Intra 16x16 prediction (8.3.3), four modes
void ntv_intra_16x16(int mode, const int top[16], const int left[16],
                     int corner, int avail, int pred[256]);

// Chroma 8x8 prediction of one component for 4:2:0 (8.3.4), four modes
void ntv_intra_chroma(int mode, const int top[8], const int left[8],
                      int corner, int avail, int pred[64]);

// Luma window for interpolation: 21x21 samples, stride 21, whose sample
// (2, 2) is the integer position of the block's top left sample
#define NTV_LUMA_WIN 21
#define NTV_LUMA_WIN_OFFSET 2

// Luma quarter-sample interpolation (8.4.2.2.1) of a w x h block (up to
// 16x16), output with stride 16
void ntv_luma_interp(const int win[441], int w, int h, int xfrac, int yfrac,
                     int pred[256]);

// Chroma window: 9x9 samples, stride 9, whose sample (0, 0) is the integer
// position of the block's top left sample
#define NTV_CHROMA_WIN 9

// Chroma eighth-sample interpolation (8.4.2.2.2) of a w x h block (up to
// 8x8), output with stride 8
void ntv_chroma_interp(const int win[81], int w, int h, int xfrac, int yfrac,
                       int pred[64]);

// Default bi-prediction average (8.4.2.3.1) of n samples
void ntv_weight_default(const int pred0[256], const int pred1[256], int n,
                        int out[256]);

// Explicit or implicit weighting of one list (8.4.2.3.2)
void ntv_weight_uni(const int pred[256], int n, int log_wd, int weight,
                    int offset, int out[256]);

// Explicit or implicit weighting of both lists (8.4.2.3.2)
void ntv_weight_bi(const int pred0[256], const int pred1[256], int n,
                   int log_wd, int weight0, int weight1, int offset0,
                   int offset1, int out[256]);

// Alpha, beta and tC0 for an indexA or indexB (Tables 8-16 and 8-17)
int ntv_deblock_alpha(int index_a);
int ntv_deblock_beta(int index_b);
int ntv_deblock_tc0(int index_a, int bs);

// Filter one line across an edge (8.7.2.3, 8.7.2.4). s[0..7] holds
// p3 p2 p1 p0 q0 q1 q2 q3, and chroma lines use s[2..5]. index_a and
// index_b already include the slice offsets.
void ntv_deblock_line(int chroma, int bs, int index_a, int index_b, int s[8]);

// Filter one edge of n lines (16 for luma, 8 for chroma) with a bS per line.
// qp_p and qp_q are QP_Y for luma and QP_C for chroma, and the offsets are
// FilterOffsetA and FilterOffsetB. Line i is s[8 * i .. 8 * i + 7].
void ntv_deblock_edge(int chroma, const int bs[16], int n, int qp_p, int qp_q,
                      int offset_a, int offset_b, int s[128]);

#ifdef __cplusplus
}
#endif

#endif
