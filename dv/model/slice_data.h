// Slice data and macroblock layer
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "records.h"
#include "syntax.h"

namespace ntv {

// Per-macroblock facts later macroblocks of the picture need
struct MbInfo {
  bool decoded = false;
  int slice = -1;
  bool intra = false;
  bool intra_nxn = false;  // I4x4 or I8x8
  bool transform_8x8 = false;
  bool pcm = false;
  bool skip = false;
  bool field = false;  // mb_field_decoding_flag of the pair in an MBAFF picture
  std::array<uint8_t, 16> intra_modes{};   // luma4x4BlkIdx order
  std::array<uint8_t, 16> total_coeff{};   // luma4x4BlkIdx order
  std::array<std::array<uint8_t, 4>, 2> chroma_total_coeff{};

  // Facts for CABAC context selection
  uint8_t cbp = 0;
  bool intra16 = false;
  bool direct16 = false;  // B_Skip or B_Direct_16x16
  uint8_t chroma_mode = 0;
  bool cbf_luma_dc = false;
  std::array<bool, 16> cbf_luma{};
  std::array<bool, 2> cbf_chroma_dc{};
  std::array<std::array<bool, 4>, 2> cbf_chroma_ac{};
  std::array<std::array<int8_t, 16>, 2> ref_idx{};  // per 4x4 block, -1 where the list is unused
  std::array<std::array<Mv, 16>, 2> mvd{};
  std::array<bool, 16> direct{};
};

struct SliceContext {
  const Sps* sps = nullptr;
  const Pps* pps = nullptr;
  const SliceHeader* header = nullptr;
  int slice_index = 0;
  unsigned width_mbs = 0;
  unsigned height_mbs = 0;  // of the picture being decoded (field rows in a field)
  std::vector<MbInfo>* mbs = nullptr;
  // First macroblock of the next slice of the picture, when the lookahead found it
  unsigned end_mb = 0;
  bool end_mb_valid = false;
  // Optional CABAC bin listener, see CabacEngine::trace, with the syntax element of the bin
  std::function<void(char kind, unsigned ctx_idx, int bin, const char* element)> bins;
  // Substitute and error flags of the slice's list entries, for emap
  std::array<std::array<uint8_t, 32>, 2> ref_emap{};
};

struct SliceOutcome {
  bool bad = false;
  std::string error;
  unsigned first_mb = 0;
  unsigned mb_count = 0;
  uint64_t bins = 0;           // CABAC bins of the slice
  uint64_t residual_bins = 0;  // of which residual syntax
};

// Decode one slice's macroblocks; every good macroblock is handed to emit together with its
// syntax line, and decoding stops at the first error
SliceOutcome decode_slice_data(const NalUnit& nal, SliceContext& context,
                               const std::function<void(const MbRec&, const std::string&)>& emit);

}  // namespace ntv
