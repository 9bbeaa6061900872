// Decoder context
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "records.h"
#include "slice_data.h"
#include "syntax.h"

namespace ntv {

struct OpenParams {
  uint64_t dpb_base = 0;
  unsigned slots = 0;
  uint64_t slot_bytes = 0;
  uint64_t ibuf_base = 0;
  uint64_t ibuf_bytes = 0;
};

// Listener for everything a context produces
struct ContextSink {
  std::function<void(const Record&)> record;
  std::function<void(const CplEntry&)> completion;
  std::function<void(const std::string&)> mb_line;
  std::function<void(const std::string&)> log;
  // CABAC bins of every slice, preceded by a slice line; left empty for no trace
  std::function<void(const std::string&)> bins;
  // Cropped output window of the picture in a slot, in luma samples
  std::function<void(int slot, unsigned x, unsigned y, unsigned width, unsigned height)> window;
};

// One frame of the DPB table
struct DpbFrame {
  bool in_use = false;
  int slot = -1;
  uint16_t serial = 0;
  unsigned frame_num = 0;
  int frame_num_wrap = 0;
  uint8_t short_fields = 0;  // fields marked as short-term references, bit 0 top and bit 1 bottom
  uint8_t long_fields = 0;   // fields marked as long-term references
  unsigned long_term_frame_idx = 0;
  bool non_existing = false;
  bool output_needed = false;
  bool errored = false;
  int32_t poc_top = 0;
  int32_t poc_bottom = 0;
  uint32_t tag = 0;
  uint32_t errmb = 0;
  uint8_t structure = PS_FRAME;
  uint8_t fields = 3;  // decoded fields

  int32_t poc() const { return poc_top < poc_bottom ? poc_top : poc_bottom; }
  bool short_ref() const { return short_fields != 0; }
  bool long_ref() const { return long_fields != 0; }
  bool ref() const { return short_fields != 0 || long_fields != 0; }
};

class DecoderContext {
 public:
  DecoderContext(unsigned ctx, const OpenParams& params, ContextSink sink);

  // A DECODE job; returns the DONE status
  void decode(const std::vector<uint8_t>& bytes, uint32_t tag, unsigned job);
  void flush(uint32_t tag, unsigned job);
  void close(uint32_t tag);

 private:
  struct Picture {
    bool active = false;
    SliceHeader first;
    const Sps* sps = nullptr;
    unsigned width_mbs = 0;
    unsigned height_mbs = 0;
    int slot = -1;
    uint16_t serial = 0;
    int32_t poc_top = 0;
    int32_t poc_bottom = 0;
    unsigned covered_end = 0;
    unsigned slices = 0;
    unsigned numbered = 0;  // slices with a slice_num, so without unparsable headers
    unsigned bad_slices = 0;
    uint32_t errmb = 0;
    std::vector<MbInfo> mbs;
    int last_first_mb = -1;
    bool field = false;
    bool bottom = false;
    bool second_field = false;
  };

  // First field of a frame that may get its second field next
  struct OpenField {
    bool valid = false;
    unsigned frame_num = 0;
    bool bottom = false;
    bool ref = false;
    uint16_t serial = 0;
    int slot = -1;
    unsigned width_mbs = 0;
    unsigned height_mbs = 0;
    uint8_t chroma_format = 1;
  };

  void handle_slice(const NalUnit& nal, const NalUnit* next_slice);
  void take_sps(const NalUnit& nal);
  void activate_pending_sps(const NalUnit& nal);
  bool new_picture(const SliceHeader& sh) const;
  void start_picture(const SliceHeader& sh);
  void finish_picture();
  void finish_unpaired_field();
  void conceal_run(unsigned first, unsigned end);
  void compute_poc(const SliceHeader& sh, const Sps& sps);
  void frame_num_gap(const SliceHeader& sh, const Sps& sps);
  void sliding_window(const Sps& sps);
  void mark_current(const SliceHeader& sh, const Sps& sps, DpbFrame& current);
  void field_mmco(const SliceHeader& sh, DpbFrame& current);
  void store_and_bump(DpbFrame current);
  bool bump();
  void unmark_oldest();
  void output(DpbFrame& frame);
  void remove_unused();
  int allocate_slot();
  std::vector<int> init_list(const SliceHeader& sh, unsigned list) const;
  void init_field_list(const SliceHeader& sh, unsigned list, std::vector<int>& refs,
                       std::vector<uint8_t>& parities) const;
  void modify_list(const SliceHeader& sh, unsigned list, std::vector<int>& refs, std::vector<bool>& substitute,
                   std::vector<uint8_t>& parities);
  int substitute_frame() const;
  unsigned dpb_size(const Sps& sps) const;
  RefEntry ref_entry(int index, bool substitute, uint8_t parity = FIELD_FRAME) const;
  uint8_t conceal_parity(int source) const;
  void log(const std::string& text);

  unsigned ctx_;
  OpenParams params_;
  ContextSink sink_;
  ParamStore store_;
  std::vector<DpbFrame> dpb_;
  std::vector<int64_t> slot_output_time_;
  int64_t output_clock_ = 0;
  uint16_t serial_ = 0;
  Picture pic_;
  OpenField open_field_;

  // Job accounting
  uint32_t tag_ = 0;
  unsigned job_ = 0;
  unsigned job_slices_ = 0;
  unsigned job_bad_slices_ = 0;
  unsigned job_unsupported_slices_ = 0;
  bool job_concealed_ = false;

  // POC and frame_num state of the previous pictures
  int32_t prev_poc_msb_ = 0;
  int32_t prev_poc_lsb_ = 0;
  int32_t prev_frame_num_offset_ = 0;
  unsigned prev_frame_num_ = 0;
  unsigned prev_ref_frame_num_ = 0;
  bool prev_had_mmco5_ = false;
  int32_t frame_num_offset_ = 0;
  int max_long_term_frame_idx_ = -1;
  bool sequence_started_ = false;

  // SPS of the coded video sequence, and a changed copy that waits for the next IDR picture
  int active_sps_id_ = -1;
  bool pending_sps_valid_ = false;
  Sps pending_sps_;
  std::vector<uint8_t> pending_sps_rbsp_;
  std::array<std::vector<uint8_t>, 32> sps_rbsp_;
};

}  // namespace ntv
