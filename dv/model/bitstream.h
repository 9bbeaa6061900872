// NAL units and RBSP bit reading
#pragma once

#include <cstddef>
#include <cstdint>
#include <stdexcept>
#include <string>
#include <vector>

namespace ntv {

// Raised on a value out of range or a read past the end of the RBSP
struct SyntaxError : std::runtime_error {
  explicit SyntaxError(const std::string& what) : std::runtime_error(what) {}
};

struct NalUnit {
  unsigned nal_ref_idc = 0;
  unsigned nal_unit_type = 0;
  std::vector<uint8_t> rbsp;  // header byte removed, emulation prevention removed
  std::size_t rbsp_bits = 0;  // bits before the stop bit
};

// Split an Annex B byte stream at start codes and remove emulation prevention bytes
std::vector<NalUnit> split_annexb(const std::vector<uint8_t>& bytes);

class BitReader {
 public:
  BitReader(const uint8_t* data, std::size_t bits) : data_(data), bits_(bits) {}

  unsigned u(unsigned n);
  bool flag() { return u(1) != 0; }
  uint32_t ue();
  int32_t se();
  // te(v) with the largest value of the syntax element
  unsigned te(unsigned range);
  unsigned ue_max(unsigned max, const char* name);
  int se_range(int min, int max, const char* name);

  bool byte_aligned() const { return (pos_ & 7) == 0; }
  bool more_rbsp_data() const { return pos_ < bits_; }
  std::size_t position() const { return pos_; }
  std::size_t size() const { return bits_; }
  void seek(std::size_t position) { pos_ = position; }
  // Longest Exp-Golomb prefix accepted, in leading zeros
  void set_ue_limit(unsigned zeros) { ue_limit_ = zeros; }

 private:
  const uint8_t* data_;
  std::size_t bits_;
  std::size_t pos_ = 0;
  unsigned ue_limit_ = 31;
};

}  // namespace ntv
