// CABAC engine self-test
#include <cstdio>
#include <random>
#include <vector>

#include "cabac_encoder.h"
#include "cabac_engine.h"

using namespace ntv;

namespace {

// Bit sink of the encoder
struct Bits {
  std::vector<uint8_t> bytes;
  unsigned count = 0;
  void put(unsigned bit) {
    if (count % 8 == 0) bytes.push_back(0);
    if (bit) bytes.back() |= uint8_t(0x80 >> (count % 8));
    count++;
  }
};

int passed = 0;
int failed = 0;

void check(bool ok, const char* name) {
  std::printf("cabac: %-40s %s\n", name, ok ? "pass" : "FAIL");
  if (ok)
    passed++;
  else
    failed++;
}

// Encode a random mix of bins, decode it back and compare
bool round_trip(unsigned seed, int slice_type, int idc, int qp, unsigned count) {
  std::mt19937 rng(seed);
  CabacEngine reference;
  reference.init_contexts(slice_type, idc, qp);
  Bits out;
  CabacEncoder enc([&out](unsigned bit) { out.put(bit); });
  enc.load_contexts(reference);

  struct Op {
    unsigned kind;
    unsigned ctx;
    unsigned bin;
  };
  std::vector<Op> ops;
  for (unsigned i = 0; i < count; i++) {
    unsigned r = rng() % 100;
    Op op{0, unsigned(rng() % 1024), 0};
    if (op.ctx == 276) op.ctx = 277;
    if (r < 70) {
      op.kind = 0;
      op.bin = (rng() % 100) < (op.ctx % 2 ? 85u : 30u);
    } else if (r < 98) {
      op.kind = 1;
      op.bin = rng() & 1;
    } else {
      op.kind = 2;
    }
    ops.push_back(op);
  }
  for (const Op& op : ops) {
    if (op.kind == 0) enc.decision(op.ctx, op.bin);
    if (op.kind == 1) enc.bypass(op.bin);
    if (op.kind == 2) enc.terminate(0);
  }
  enc.terminate(1);

  CabacEngine dec;
  dec.set_data(out.bytes.data(), out.bytes.size());
  dec.init_contexts(slice_type, idc, qp);
  dec.start(0);
  for (const Op& op : ops) {
    int bin = 0;
    if (op.kind == 0) bin = dec.decision(op.ctx);
    if (op.kind == 1) bin = dec.bypass();
    if (op.kind == 2) bin = dec.terminate();
    if (unsigned(bin) != op.bin) return false;
    if (dec.range() < 256 || dec.offset() >= dec.range()) return false;
  }
  if (dec.terminate() != 1) return false;

  // After a terminating 1 the decoder has read exactly the bits the encoder's flush wrote
  return dec.bit_position() == out.count;
}

}  // namespace

int main() {
  std::printf("cabac: loading context table\n");
  const CabacInitTable& table = cabac_init_table();
  check(table.m[0][0] == 20 && table.n[0][0] == -15 && table.m[1][11] == 23 && table.n[1][11] == 33,
        "table spot values, Tables 9-12 and 9-13");
  check(table.m[0][399] == 31 && table.n[0][399] == 21 && table.m[3][401] == 17 && table.n[3][401] == 61,
        "table spot values, Table 9-16");

  // ctxIdx 0 in an I slice at QP 26: preCtxState 17, so pStateIdx 46 and valMPS 0
  CabacEngine e;
  e.init_contexts(2, 0, 26);
  check(e.state(0) == 46 && e.mps(0) == 0 && e.state(276) == 63, "context init, I slice QP 26");

  // ctxIdx 11 at cabac_init_idc 0, QP 40: (23*40>>4)+33 = 90, so pStateIdx 26 and valMPS 1
  e.init_contexts(0, 0, 40);
  check(e.state(11) == 26 && e.mps(11) == 1, "context init, P slice idc 0 QP 40");

  const int configs[][3] = {{2, 0, 26}, {0, 0, 30}, {1, 1, 12}, {0, 2, 45}, {1, 2, 0}, {2, 0, 51}};
  unsigned seed = 1;
  for (const auto& c : configs) {
    char name[64];
    std::snprintf(name, sizeof name, "round trip type %d idc %d qp %d", c[0], c[1], c[2]);
    bool ok = true;
    for (unsigned run = 0; run < 20 && ok; run++) ok = round_trip(seed++, c[0], c[1], c[2], 5000);
    check(ok, name);
  }

  // The C interface for DPI-C decodes the same bins as the class
  {
    Bits out;
    CabacEncoder enc([&out](unsigned bit) { out.put(bit); });
    CabacEngine reference;
    reference.init_contexts(0, 1, 33);
    enc.load_contexts(reference);
    std::mt19937 rng(99);
    std::vector<unsigned> bins;
    for (unsigned i = 0; i < 3000; i++) {
      bins.push_back(rng() % 4 == 0);
      if (i % 5 == 4)
        enc.bypass(bins.back());
      else
        enc.decision(40 + i % 7, bins.back());
    }
    enc.terminate(1);
    void* handle = ntv_cabac_create();
    for (uint8_t b : out.bytes) ntv_cabac_push_byte(handle, b);
    ntv_cabac_init_contexts(handle, 0, 1, 33);
    ntv_cabac_start(handle, 0);
    bool ok = ntv_cabac_state(handle, 40) == int(reference.state(40) | (reference.mps(40) << 6)) &&
              ntv_cabac_range(handle) == 510;
    for (unsigned i = 0; i < bins.size() && ok; i++) {
      int bin = i % 5 == 4 ? ntv_cabac_bypass(handle) : ntv_cabac_decision(handle, int(40 + i % 7));
      ok = unsigned(bin) == bins[i] && ntv_cabac_range(handle) >= 256 && ntv_cabac_offset(handle) < ntv_cabac_range(handle);
    }
    ok = ok && ntv_cabac_terminate(handle) == 1 && ntv_cabac_bit_position(handle) == int(out.count);
    ntv_cabac_destroy(handle);
    check(ok, "C interface");
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
