// NAL units and RBSP bit reading
#include "bitstream.h"

namespace ntv {

namespace {

// Drop trailing zero bytes and find the stop bit
std::size_t rbsp_payload_bits(const std::vector<uint8_t>& rbsp) {
  std::size_t n = rbsp.size();
  while (n > 0 && rbsp[n - 1] == 0) n--;
  if (n == 0) return 0;
  uint8_t last = rbsp[n - 1];
  unsigned trailing = 0;
  while (!((last >> trailing) & 1)) trailing++;
  return n * 8 - trailing - 1;
}

}  // namespace

std::vector<NalUnit> split_annexb(const std::vector<uint8_t>& bytes) {
  std::vector<NalUnit> units;
  std::size_t i = 0;
  std::size_t n = bytes.size();

  // Find the first start code
  auto next_start = [&](std::size_t from) {
    for (std::size_t k = from; k + 2 < n; k++)
      if (bytes[k] == 0 && bytes[k + 1] == 0 && bytes[k + 2] == 1) return k;
    return n;
  };

  i = next_start(0);
  while (i < n) {
    std::size_t begin = i + 3;
    std::size_t end = next_start(begin);
    std::size_t stop = end;
    while (stop > begin && bytes[stop - 1] == 0) stop--;
    // A NAL unit with forbidden_zero_bit set is dropped
    if (stop > begin && !(bytes[begin] & 0x80)) {
      NalUnit unit;
      uint8_t header = bytes[begin];
      unit.nal_ref_idc = (header >> 5) & 3;
      unit.nal_unit_type = header & 31;

      // Remove emulation prevention bytes
      unsigned zeros = 0;
      for (std::size_t k = begin + 1; k < stop; k++) {
        uint8_t b = bytes[k];
        if (zeros >= 2 && b == 3) {
          zeros = 0;
          continue;
        }
        unit.rbsp.push_back(b);
        zeros = b == 0 ? zeros + 1 : 0;
      }
      unit.rbsp_bits = rbsp_payload_bits(unit.rbsp);
      units.push_back(std::move(unit));
    }
    i = end;
  }
  return units;
}

unsigned BitReader::u(unsigned n) {
  if (pos_ + n > bits_) throw SyntaxError("read past the end of the RBSP");
  unsigned v = 0;
  for (unsigned i = 0; i < n; i++) {
    v = (v << 1) | ((data_[pos_ >> 3] >> (7 - (pos_ & 7))) & 1);
    pos_++;
  }
  return v;
}

uint32_t BitReader::ue() {
  unsigned zeros = 0;
  while (u(1) == 0) {
    if (++zeros > ue_limit_) throw SyntaxError("Exp-Golomb prefix too long");
  }
  if (zeros == 0) return 0;
  uint64_t value = (uint64_t(1) << zeros) - 1 + u(zeros);
  if (value > 0xFFFFFFFEull) throw SyntaxError("Exp-Golomb value out of range");
  return uint32_t(value);
}

int32_t BitReader::se() {
  uint32_t k = ue();
  return (k & 1) ? int32_t((k + 1) / 2) : -int32_t(k / 2);
}

unsigned BitReader::te(unsigned range) {
  if (range == 0) return 0;
  if (range == 1) return u(1) ? 0 : 1;
  return ue();
}

unsigned BitReader::ue_max(unsigned max, const char* name) {
  uint32_t v = ue();
  if (v > max) throw SyntaxError(std::string(name) + " out of range");
  return v;
}

int BitReader::se_range(int min, int max, const char* name) {
  int32_t v = se();
  if (v < min || v > max) throw SyntaxError(std::string(name) + " out of range");
  return v;
}

}  // namespace ntv
