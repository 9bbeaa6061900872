// CAVLC code tables
#pragma once

#include <cstdint>

namespace ntv {

struct Code {
  uint8_t length;
  uint16_t bits;
};

// coeff_token, H.264 Table 9-5: [nC class][TotalCoeff * 4 + TrailingOnes]; classes are
// 0 <= nC < 2, 2 <= nC < 4, 4 <= nC < 8, 8 <= nC and nC = -1
extern const Code kCoeffToken[4][17 * 4];
extern const Code kCoeffTokenChromaDc[5 * 4];

// total_zeros, H.264 Tables 9-7 and 9-8 [tzVlcIndex - 1][total_zeros]; 9-9 (a) for chroma DC
extern const Code kTotalZeros[15][16];
extern const Code kTotalZerosChromaDc[3][4];

// run_before, H.264 Table 9-10 [min(zerosLeft, 7) - 1][run_before]
extern const Code kRunBefore[7][15];

// coded_block_pattern, H.264 Table 9-4 [codeNum]: Intra_4x4 and Intra_8x8, then Inter
extern const uint8_t kCbpIntra[48];
extern const uint8_t kCbpInter[48];
extern const uint8_t kCbpIntraMono[16];
extern const uint8_t kCbpInterMono[16];

}  // namespace ntv
