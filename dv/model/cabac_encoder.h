// CABAC arithmetic encoder
#pragma once

#include <cstdint>
#include <functional>

#include "cabac_engine.h"

namespace ntv {

class CabacEncoder {
 public:
  explicit CabacEncoder(std::function<void(unsigned)> put) : put_(std::move(put)) {}

  uint8_t p_state[1024] = {};
  uint8_t val_mps[1024] = {};

  // Copy the context states of a decoder initialized for the same slice
  void load_contexts(const CabacEngine& engine) {
    for (unsigned i = 0; i < 1024; i++) {
      p_state[i] = uint8_t(engine.state(i));
      val_mps[i] = uint8_t(engine.mps(i));
    }
  }

  // InitEncoder, 9.3.4.1
  void start() {
    low_ = 0;
    range_ = 510;
    first_bit_ = true;
    outstanding_ = 0;
  }

  void decision(unsigned ctx, unsigned bin) {
    unsigned p = p_state[ctx];
    unsigned r_lps = kRangeTabLps[p][(range_ >> 6) & 3];
    range_ -= r_lps;
    if (bin != val_mps[ctx]) {
      low_ += range_;
      range_ = r_lps;
      if (p == 0) val_mps[ctx] = uint8_t(1 - val_mps[ctx]);
      p_state[ctx] = kTransIdxLps[p];
    } else {
      p_state[ctx] = kTransIdxMps[p];
    }
    renormalize();
  }

  void bypass(unsigned bin) {
    low_ <<= 1;
    if (bin) low_ += range_;
    if (low_ >= 1024) {
      put_bit(1);
      low_ -= 1024;
    } else if (low_ < 512) {
      put_bit(0);
    } else {
      low_ -= 512;
      outstanding_++;
    }
  }

  // EncodeDecisionTerminate, with EncodeFlush after a 1; the last bit written is 1
  void terminate(unsigned bin) {
    range_ -= 2;
    if (bin) {
      low_ += range_;
      range_ = 2;
      renormalize();
      put_bit((low_ >> 9) & 1);
      put_((low_ >> 8) & 1);
      put_(1);
    } else {
      renormalize();
    }
  }

 private:
  void put_bit(unsigned bit) {
    if (first_bit_)
      first_bit_ = false;
    else
      put_(bit);
    for (; outstanding_ > 0; outstanding_--) put_(1 - bit);
  }

  void renormalize() {
    while (range_ < 256) {
      if (low_ < 256) {
        put_bit(0);
      } else if (low_ >= 512) {
        low_ -= 512;
        put_bit(1);
      } else {
        low_ -= 256;
        outstanding_++;
      }
      range_ <<= 1;
      low_ <<= 1;
    }
  }

  std::function<void(unsigned)> put_;
  unsigned low_ = 0;
  unsigned range_ = 510;
  bool first_bit_ = true;
  unsigned outstanding_ = 0;
};

}  // namespace ntv
